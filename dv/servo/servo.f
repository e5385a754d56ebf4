../../rtl/pkg/abq_pkg.sv
../../rtl/if/abq_lane_if.sv
../../rtl/if/abq_epoch_if.sv
../../rtl/if/abq_servo_ctl_if.sv
../../rtl/if/abq_slot_ctl_if.sv
../../rtl/if/abq_offset_if.sv
../../rtl/if/abq_record_if.sv
../../rtl/if/abq_bg_sample_if.sv
../../rtl/if/abq_residual_if.sv
../../rtl/if/abq_acq_handoff_if.sv
../../rtl/servo/abq_recip.sv
../../rtl/servo/abq_pilot_tap.sv
../../rtl/servo/abq_epoch_gen.sv
../../rtl/servo/abq_servo_sat.sv
../../rtl/servo/abq_servo_mul.sv
../../rtl/servo/abq_servo_status.sv
../../rtl/servo/abq_servo_gain.sv
../../rtl/servo/abq_servo_photon.sv
../../rtl/servo/abq_servo_search.sv
../../rtl/servo/abq_servo_settle.sv
../../rtl/servo/abq_servo_detect.sv
../../rtl/servo/abq_servo_loop.sv
../../rtl/servo/abq_servo_standby.sv
../../rtl/servo/abq_servo_switch.sv
../../rtl/servo/abq_servo.sv
../../rtl/slot/abq_slot_pkg.sv
../../rtl/slot/abq_slot_queue.sv
../../rtl/slot/abq_slot_lane.sv
../../rtl/slot/abq_frame_track.sv
../../rtl/slot/abq_slot_out.sv
../../rtl/slot/abq_slot_map.sv
../../rtl/chk/abq_chk_reset.sv
../../rtl/chk/abq_servo_chk.sv
../../rtl/chk/abq_servo_loop_chk.sv
../../rtl/chk/abq_servo_search_chk.sv
../../rtl/chk/abq_servo_settle_chk.sv
../../rtl/chk/abq_pilot_switch_chk.sv
../../rtl/chk/abq_slot_map_chk.sv
servo_expect_pkg.sv
tb_abq_servo.sv
../cover/abq_servo_cover.sv
../cover/abq_pilot_switch_cover.sv
