../../rtl/pkg/abq_pkg.sv
../../rtl/if/abq_record_if.sv
../../rtl/if/abq_lane_if.sv
../../rtl/if/abq_stats_ctl_if.sv
../../rtl/lib/abq_ram_sp.sv
../../rtl/models/abq_sram_model.sv
../../rtl/models/fakeram7_256x32.sv
../../rtl/stats/abq_stats_hist.sv
../../rtl/stats/abq_stats.sv
../../rtl/chk/abq_stats_hist_chk.sv
../../rtl/chk/abq_chk_reset.sv
../../rtl/chk/abq_stats_chk.sv
tb_abq_stats.sv
tb_abq_stats_narrow.sv
