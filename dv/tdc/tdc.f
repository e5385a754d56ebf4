../../rtl/pkg/abq_pkg.sv
../../rtl/if/abq_raw_event_if.sv
../../rtl/if/abq_tdc_ctl_if.sv
../../rtl/if/abq_timed_event_if.sv
../../rtl/if/abq_bg_sample_if.sv
../../rtl/lib/abq_sync.sv
../../rtl/lib/abq_ram_1r1w.sv
../../rtl/lib/abq_ram_sp.sv
../../rtl/models/abq_sram_model.sv
../../rtl/models/fakeram7_256x32.sv
../../rtl/tdc/abq_timebase.sv
../../rtl/tdc/abq_ones_count.sv
../../rtl/tdc/abq_tdc_fe.sv
../../rtl/tdc/abq_tdc_table_init.sv
../../rtl/tdc/abq_tdc_table_window.sv
../../rtl/tdc/abq_tdc_table.sv
../../rtl/tdc/abq_tdc_lookup.sv
../../rtl/tdc/abq_tdc_hist.sv
../../rtl/tdc/abq_tdc_build_ctl.sv
../../rtl/tdc/abq_tdc_cal.sv
../../rtl/chk/abq_chk_reset.sv
../../rtl/chk/abq_timebase_chk.sv
../../rtl/chk/abq_tdc_fe_chk.sv
../../rtl/chk/abq_tdc_cal_chk.sv
tdc_tb_pkg.sv
tb_abq_tdc.sv
../cover/abq_cal_cover.sv
