// Stats testbench with 6-bit counters, so saturation is reached in a short run
module tb_abq_stats_narrow;
  tb_abq_stats #(.COUNT_W(6)) u_bench ();
endmodule
