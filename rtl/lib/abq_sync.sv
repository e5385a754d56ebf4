// Two-flop synchronizer
module abq_sync #(
    parameter int unsigned WIDTH = 1
) (
    input  logic             clk,
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q
);

  // A library synchronizer cell replaces this pair in a real flow, so the
  // flops carry no reset and nothing but the wrapper may touch them.
  logic [WIDTH-1:0] meta;

  always_ff @(posedge clk) begin
    meta <= d;
    q    <= meta;
  end

endmodule
