// Saturating sift counts and their copy at the stats snapshot. Increments
// come registered, a cycle after the cycle they count in, and the stats
// unit's take comes a cycle after the take cycle, so the two line up.
module abq_sift_count #(
    parameter int unsigned COUNT_W = abq_pkg::SIFT_COUNTER_W
) (
    input logic clk,
    input logic rst_n,
    input logic taken,
    input abq_sift_pkg::increments_t increments,
    output logic [abq_pkg::SIFT_COUNTERS-1:0][abq_pkg::SIFT_COUNTER_W-1:0] snapshot,
    output logic [abq_pkg::SIFT_COUNTERS-1:0][abq_pkg::SIFT_COUNTER_W-1:0] running_count
);
  import abq_pkg::*;
  import abq_sift_pkg::*;

  localparam logic [COUNT_W:0] COUNT_MAX = {1'b0, {COUNT_W{1'b1}}};

  logic [SIFT_COUNTERS-1:0][COUNT_W-1:0] live;
  logic [SIFT_COUNTERS-1:0][COUNT_W-1:0] copy;

  function automatic logic [COUNT_W-1:0] add_saturate(input logic [COUNT_W-1:0] value,
                                                      input logic [INCREMENT_W-1:0] step);
    logic [COUNT_W:0] sum;
    sum = {1'b0, value} + (COUNT_W + 1)'(step);
    return sum > COUNT_MAX ? COUNT_MAX[COUNT_W-1:0] : sum[COUNT_W-1:0];
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live <= '0;
      copy <= '0;
    end else begin
      for (int index = 0; index < SIFT_COUNTERS; index++) begin
        if (taken) begin
          copy[index] <= live[index];
          live[index] <= COUNT_W'(increments[index]);
        end else begin
          live[index] <= add_saturate(live[index], increments[index]);
        end
      end
    end
  end

  always_comb begin
    for (int index = 0; index < SIFT_COUNTERS; index++) begin
      snapshot[index] = SIFT_COUNTER_W'(copy[index]);
      running_count[index] = SIFT_COUNTER_W'(live[index]);
    end
  end

endmodule
