// The sifting testbench with 8-bit counts, to reach saturation
module tb_abq_sift_narrow;
  tb_abq_sift #(.COUNT_W(8)) u_tb ();
endmodule
