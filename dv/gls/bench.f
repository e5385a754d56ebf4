../../rtl/pkg/abq_pkg.sv
../top/abq_tb_pkg.sv
../top/abq_tb_latch.sv
../top/abq_tb_apb.sv
../top/abq_tb_axi_mem.sv
../top/abq_tb_host.sv
../top/abq_tb_decoy.sv
../top/abq_tb_dco.sv
../top/abq_tb_script.sv
../top/tb_abq_top.sv
abq_gls_x_check.sv
../../rtl/models/abq_sram_model.sv
../../rtl/models/fakeram_256x128.sv
../../rtl/models/fakeram7_256x32.sv
../../rtl/models/fakeram7_256x256.sv
../../rtl/models/fakeram7_2048x39.sv
../../rtl/models/fakeregfile_128x64.sv
