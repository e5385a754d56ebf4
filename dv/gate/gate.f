../../rtl/pkg/abq_pkg.sv
../../rtl/if/abq_epoch_if.sv
../../rtl/if/abq_raw_event_if.sv
../../rtl/if/abq_stats_ctl_if.sv
../../rtl/if/abq_gate_ctl_if.sv
../../rtl/gate/abq_gate_table.sv
../../rtl/gate/abq_gate_start.sv
../../rtl/gate/abq_gate_walker.sv
../../rtl/gate/abq_gate_out.sv
../../rtl/gate/abq_gate_count.sv
../../rtl/gate/abq_gate_gen.sv
../../rtl/chk/abq_gate_gen_chk.sv
../cover/abq_gate_cover.sv
tb_abq_gate_gen.sv
tb_abq_gate_gen_narrow.sv
