-F ../../rtl/abq_sim.f
-F ../../rtl/abq_chk.f
abq_tb_pkg.sv
abq_tb_latch.sv
abq_tb_apb.sv
abq_tb_axi_mem.sv
abq_tb_host.sv
abq_tb_decoy.sv
abq_tb_dco.sv
abq_tb_script.sv
abq_tb_epoch_monitor.sv
tb_abq_top.sv
-F ../cover/cover.f
