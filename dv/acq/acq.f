../../rtl/pkg/abq_pkg.sv
../../rtl/acq/abq_acq_pkg.sv
../../rtl/if/abq_lane_if.sv
../../rtl/if/abq_servo_ctl_if.sv
../../rtl/if/abq_acq_handoff_if.sv
../../rtl/lib/abq_ram_sp.sv
../../rtl/models/abq_sram_model.sv
../../rtl/models/fakeram7_2048x39.sv
../../rtl/servo/abq_servo_mul.sv
../../rtl/acq/abq_acq_div.sv
../../rtl/acq/abq_acq_mul.sv
../../rtl/acq/abq_acq_nco.sv
../../rtl/acq/abq_acq_hist.sv
../../rtl/acq/abq_acq_corr.sv
../../rtl/acq/abq_acq_scan.sv
../../rtl/acq/abq_acq_select.sv
../../rtl/acq/abq_acq_add.sv
../../rtl/acq/abq_acq_solve.sv
../../rtl/acq/abq_acq_control.sv
../../rtl/acq/abq_pilot_acq.sv
../../rtl/chk/abq_chk_reset.sv
../../rtl/chk/abq_acq_hist_chk.sv
../../rtl/chk/abq_pilot_acq_chk.sv
tb_abq_pilot_acq.sv
