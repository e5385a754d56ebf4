// Number of ones in a snapshot, in two registered stages.
// The first stage counts each 12-bit group through 3-bit full adders, and the
// second adds the group counts in a balanced tree. A bubble swaps a one and a
// zero near the transition, which leaves the count alone.
module abq_ones_count #(
    parameter int unsigned WIDTH   = abq_pkg::TAPS,
    parameter int unsigned COUNT_W = abq_pkg::CODE_W
) (
    input  logic               clk,
    input  logic [  WIDTH-1:0] bits,
    output logic [COUNT_W-1:0] count
);

  localparam int unsigned TRIPLE_W = 3;
  localparam int unsigned TRIPLES = WIDTH / TRIPLE_W;
  localparam int unsigned PAIRS = TRIPLES / 2;
  localparam int unsigned GROUP_W = 4 * TRIPLE_W;
  localparam int unsigned GROUPS = WIDTH / GROUP_W;
  localparam int unsigned PAIR_COUNT_W = $clog2(2 * TRIPLE_W + 1);
  localparam int unsigned GROUP_COUNT_W = $clog2(GROUP_W + 1);
  localparam int unsigned NODES = 2 * GROUPS - 1;

  if (GROUPS * GROUP_W != WIDTH || (GROUPS & (GROUPS - 1)) != 0) begin : g_bad_width
    $error("abq_ones_count: WIDTH must be 12 times a power of two");
  end

  if (COUNT_W < $clog2(WIDTH + 1)) begin : g_bad_count_width
    $error("abq_ones_count: COUNT_W too narrow");
  end

  function automatic logic [1:0] ones_in_triple(input logic [TRIPLE_W-1:0] triple);
    logic carry;
    logic sum;
    carry = (triple[0] & triple[1]) | (triple[2] & (triple[0] ^ triple[1]));
    sum   = ^triple;
    return {carry, sum};
  endfunction

  logic [1:0] triple_count[TRIPLES];
  logic [PAIR_COUNT_W-1:0] pair_count[PAIRS];
  logic [GROUP_COUNT_W-1:0] group_count[GROUPS];
  logic [GROUP_COUNT_W-1:0] group_count_q[GROUPS];
  logic [COUNT_W-1:0] tree[NODES];

  // Stage 1: full adders, then ones per 12-bit group
  always_comb begin
    for (int triple = 0; triple < TRIPLES; triple++) begin
      triple_count[triple] = ones_in_triple(bits[triple*TRIPLE_W+:TRIPLE_W]);
    end
    for (int pair = 0; pair < PAIRS; pair++) begin
      pair_count[pair] = PAIR_COUNT_W'(triple_count[2*pair])
          + PAIR_COUNT_W'(triple_count[2*pair+1]);
    end
    for (int group = 0; group < GROUPS; group++) begin
      group_count[group] = GROUP_COUNT_W'(pair_count[2*group])
          + GROUP_COUNT_W'(pair_count[2*group+1]);
    end
  end

  always_ff @(posedge clk) begin
    group_count_q <= group_count;
  end

  // Stage 2: balanced adder tree, leaves at the top of the heap
  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      tree[GROUPS-1+group] = COUNT_W'(group_count_q[group]);
    end
    for (int node = GROUPS - 2; node >= 0; node--) begin
      tree[node] = tree[2*node+1] + tree[2*node+2];
    end
  end

  always_ff @(posedge clk) begin
    count <= tree[0];
  end

endmodule
