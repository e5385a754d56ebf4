-F abq.f
models/abq_sram_model.sv
models/fakeram_256x128.sv
models/fakeram7_256x32.sv
models/fakeram7_256x256.sv
models/fakeram7_2048x39.sv
models/fakeregfile_128x64.sv
