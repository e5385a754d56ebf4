# Ring proof at a 16-beat buffer, two bursts outstanding and rings of one to three 256-byte
# blocks: no W beat writes a ring entry outside [RING_WR, RING_RD - 1) while the host frees only
# reported entries. The buffer banks are cut out after prep, so their read data is free. The
# property never looks at W data, so the cut only adds behaviour.
# bmc: 15 cycles from reset (about 13 of traffic), which reaches neither a full ring nor a wrap.
# prove: 1-induction with the harness lemmas, limited to 10 minutes. It has not concluded, so the
# proof is undecided and fails.
[tasks]
prove
bmc

[options]
prove: mode prove
prove: timeout 600
prove: depth 1
bmc: mode bmc
bmc: depth 15

[engines]
prove: smtbmc yices
bmc: abc bmc3

[script]
read_slang --top abq_dma_formal abq_pkg.sv abq_record_if.sv abq_dma_ctl_if.sv abq_axi_wr_if.sv abq_ram_sp.sv abq_dma_pkg.sv abq_dma_admit.sv abq_dma_pack.sv abq_dma_axi.sv abq_dma_report.sv abq_dma.sv abq_dma_formal.sv
prep -top abq_dma_formal
delete abq_dma_formal/u_dma.g_bank*.u_ram.g_flops.mem

[files]
../rtl/pkg/abq_pkg.sv
../rtl/if/abq_record_if.sv
../rtl/if/abq_dma_ctl_if.sv
../rtl/if/abq_axi_wr_if.sv
../rtl/lib/abq_ram_sp.sv
../rtl/dma/abq_dma_pkg.sv
../rtl/dma/abq_dma_admit.sv
../rtl/dma/abq_dma_pack.sv
../rtl/dma/abq_dma_axi.sv
../rtl/dma/abq_dma_report.sv
../rtl/dma/abq_dma.sv
abq_dma_formal.sv
