../../rtl/pkg/abq_pkg.sv
../../rtl/slot/abq_slot_pkg.sv
../../rtl/chk/abq_chk_reset.sv
../../rtl/chk/abq_slot_map_chk.sv
tb_abq_slot_map_chk.sv
