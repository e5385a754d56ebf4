// Gate generator testbench with 8-bit counts, so every count saturates in a short run
module tb_abq_gate_gen_narrow;
  tb_abq_gate_gen #(.COUNT_W(8)) u_bench ();
endmodule
