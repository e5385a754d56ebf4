// Out-of-reset qualifier for the bound checkers
module abq_chk_reset #(
    parameter int unsigned CYCLES = 1
) (
    input  logic clk,
    input  logic rst_n,
    output logic out_of_reset
);

  // After a reset of one cycle $past() still returns the value from before
  // it, so a property that looks CYCLES cycles back waits until rst_n has
  // been high that long. Bit k of the history is rst_n k + 1 cycles ago.
  logic [CYCLES-1:0] history;

  always_ff @(posedge clk) begin
    history <= CYCLES'({history, rst_n});
  end

  assign out_of_reset = rst_n && &history;

endmodule
