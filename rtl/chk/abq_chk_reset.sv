// Out-of-reset qualifier for the bound checkers
module abq_chk_reset (
    input  logic clk,
    input  logic rst_n,
    output logic out_of_reset
);

  // After a one-cycle reset $past() still returns the value from before it,
  // so properties that look back or ahead wait one more cycle
  logic last_rst_n;

  always_ff @(posedge clk) begin
    last_rst_n <= rst_n;
  end

  assign out_of_reset = rst_n && last_rst_n;

endmodule
