../../rtl/pkg/abq_pkg.sv
../../rtl/if/abq_record_if.sv
../../rtl/if/abq_dma_ctl_if.sv
../../rtl/if/abq_axi_wr_if.sv
../../rtl/lib/abq_ram_sp.sv
../../rtl/models/abq_sram_model.sv
../../rtl/models/fakeram_256x128.sv
../../rtl/dma/abq_dma_pkg.sv
../../rtl/dma/abq_dma_admit.sv
../../rtl/dma/abq_dma_pack.sv
../../rtl/dma/abq_dma_axi.sv
../../rtl/dma/abq_dma_report.sv
../../rtl/dma/abq_dma.sv
../../rtl/chk/abq_chk_reset.sv
../../rtl/chk/abq_dma_chk.sv
tb_abq_dma_mem.sv
tb_abq_dma.sv
../cover/abq_dma_cover.sv
