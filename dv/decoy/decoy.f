../../rtl/pkg/abq_pkg.sv
../../rtl/if/abq_record_if.sv
../../rtl/if/abq_decoy_tap_if.sv
../../rtl/if/abq_fsync_verdict_if.sv
../../rtl/if/abq_decoy_ctl_if.sv
../../rtl/lib/abq_ram_sp.sv
../../rtl/models/abq_sram_model.sv
../../rtl/models/fakeram7_2048x39.sv
../../rtl/decoy/abq_decoy_pkg.sv
../../rtl/decoy/abq_decoy_table.sv
../../rtl/decoy/abq_decoy_queue.sv
../../rtl/decoy/abq_decoy_frame.sv
../../rtl/decoy/abq_decoy_events.sv
../../rtl/decoy/abq_decoy_judge.sv
../../rtl/decoy/abq_decoy.sv
../../rtl/chk/abq_decoy_chk.sv
../cover/abq_decoy_cover.sv
tb_abq_decoy.sv
tb_abq_decoy_narrow.sv
