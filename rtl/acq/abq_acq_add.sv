// Wide add over two registered stages. The first adds three chunks of at
// most CHUNK_W bits apart, the second takes the carries between them, so
// the sum of operands held steady is good two cycles later.
module abq_acq_add #(
    parameter int unsigned WIDTH   = 82,
    parameter int unsigned CHUNK_W = 28
) (
    input logic clk,

    input  logic [WIDTH-1:0] a,
    input  logic [WIDTH-1:0] b,
    input  logic             carry_in,
    output logic [WIDTH-1:0] sum
);

  localparam int unsigned TOP_W = WIDTH - 2 * CHUNK_W;

  logic [CHUNK_W-1:0] low;
  logic [CHUNK_W-1:0] mid;
  logic [TOP_W-1:0] top;
  logic low_carry;
  logic mid_carry;
  logic top_carry;

  // Chunks
  always_ff @(posedge clk) begin
    {low_carry, low} <= {1'b0, a[CHUNK_W-1:0]} + {1'b0, b[CHUNK_W-1:0]} + (CHUNK_W + 1)'(carry_in);
    {mid_carry, mid} <= {1'b0, a[CHUNK_W+:CHUNK_W]} + {1'b0, b[CHUNK_W+:CHUNK_W]};
    top <= a[WIDTH-1-:TOP_W] + b[WIDTH-1-:TOP_W];
  end

  // Carries
  assign top_carry = mid_carry || low_carry && mid == '1;

  always_ff @(posedge clk) begin
    sum <= {top + TOP_W'(top_carry), mid + CHUNK_W'(low_carry), low};
  end

endmodule
