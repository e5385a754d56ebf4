# Ring proof at 32-byte blocks (4 words, 2 beats), a 4-beat buffer, two bursts outstanding and
# rings of one to three blocks: no W beat writes a ring entry outside [RING_WR, RING_RD - 1) while
# the host frees only reported entries. Records carry no data and the buffer banks are cut out;
# the admission clock and both age counters are cut points, so stamps, flushes and reports may
# come at any time. The property never reads any of these, so the cuts only add behaviour. The
# model is mapped to gates so that the unread data bits drop out (about 450 flops).
# bmc: 22 cycles from reset (steps 0 to 21), passed in 3 minutes. A 1-block ring needs more than
# 28 cycles to fill and wrap, so the bounded task covers neither a full ring nor a wrap.
# prove: abc pdr with the harness lemmas, limited to 5 minutes. It has not concluded (frame 13
# at the limit, frame 19 after 7 minutes without one), so the proof is undecided and fails.
[tasks]
prove
bmc

[options]
prove: mode prove
prove: timeout 300
bmc: mode bmc
bmc: depth 22

[engines]
prove: abc pdr
bmc: abc bmc3

[script]
prove: read_slang -D RING_LEMMAS --top abq_dma_formal abq_pkg.sv abq_record_if.sv abq_dma_ctl_if.sv abq_axi_wr_if.sv abq_ram_sp.sv abq_dma_pkg.sv abq_dma_admit.sv abq_dma_pack.sv abq_dma_axi.sv abq_dma_report.sv abq_dma.sv abq_dma_formal.sv
bmc: read_slang --top abq_dma_formal abq_pkg.sv abq_record_if.sv abq_dma_ctl_if.sv abq_axi_wr_if.sv abq_ram_sp.sv abq_dma_pkg.sv abq_dma_admit.sv abq_dma_pack.sv abq_dma_axi.sv abq_dma_report.sv abq_dma.sv abq_dma_formal.sv
prep -top abq_dma_formal
delete abq_dma_formal/u_dma.g_bank*.u_ram.g_flops.mem
cutpoint abq_dma_formal/w:u_dma.now abq_dma_formal/w:u_dma.u_report.oldest_age abq_dma_formal/w:u_dma.u_admit.open_age
setattr -mod -unset keep abq_dma_formal
memory_map
techmap
opt -fast -purge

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
