// The decoy testbench with 4-bit frame counts and 8-bit results, to reach
// the frame limit and saturation
module tb_abq_decoy_narrow;
  tb_abq_decoy #(
      .FRAME_COUNT_W(4),
      .COUNT_W(8)
  ) u_tb ();
endmodule
