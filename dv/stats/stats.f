../../rtl/pkg/abq_pkg.sv
../../rtl/if/abq_record_if.sv
../../rtl/if/abq_stats_ctl_if.sv
../../rtl/lib/abq_ram_1r1w.sv
../../rtl/models/fakeregfile_128x64.sv
../../rtl/stats/abq_stats_hist.sv
../../rtl/stats/abq_stats.sv
../../rtl/chk/abq_stats_hist_chk.sv
../../rtl/chk/abq_stats_chk.sv
tb_abq_stats.sv
tb_abq_stats_narrow.sv
