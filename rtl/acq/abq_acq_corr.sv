// Cyclic correlator of one hypothesis histogram with the template. Bins
// stream in once per cycle, the last fifteen bins first (pre-roll) and then
// bins 0 to 2047, so the score of main bin k is the sum over the taps j of
// tap j times bin k - 15 + j. A score leaves four cycles after its bin.
module abq_acq_corr #(
    parameter int unsigned COUNT_W = 16,
    parameter int unsigned TAPS    = 16,
    parameter int unsigned TAP_W   = 8,
    parameter int unsigned SCORE_W = 28
) (
    input logic clk,
    input logic rst_n,

    input logic signed [   TAPS-1:0][TAP_W-1:0] taps,
    input logic                                 bin_valid,
    input logic                                 bin_main,
    input logic        [COUNT_W-1:0]            bin_count,

    output logic                      score_valid,
    output logic signed [SCORE_W-1:0] score
);

  localparam int unsigned PRODUCT_W = COUNT_W + TAP_W + 1;
  localparam int unsigned GROUPS = 4;
  localparam int unsigned GROUP_TAPS = TAPS / GROUPS;

  // Window of the last sixteen bins, newest in element 0
  logic [TAPS-1:0][COUNT_W-1:0] window;

  always_ff @(posedge clk) begin
    if (bin_valid) begin
      window <= {window[TAPS-2:0], bin_count};
    end
  end

  // Products, group sums, total
  logic [2:0] stage_valid;
  logic signed [PRODUCT_W-1:0] product[TAPS];
  logic signed [SCORE_W-1:0] group_sum[GROUPS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
      score_valid <= 1'b0;
    end else begin
      stage_valid <= {stage_valid[1:0], bin_valid && bin_main};
      score_valid <= stage_valid[2];
    end
  end

  always_ff @(posedge clk) begin
    logic signed [SCORE_W-1:0] partial;
    logic signed [SCORE_W-1:0] total;

    for (int j = 0; j < TAPS; j++) begin
      product[j] <= $signed(taps[j]) * $signed({1'b0, window[TAPS-1-j]});
    end

    for (int g = 0; g < GROUPS; g++) begin
      partial = '0;
      for (int j = 0; j < GROUP_TAPS; j++) begin
        partial = partial + SCORE_W'(product[g*GROUP_TAPS+j]);
      end
      group_sum[g] <= partial;
    end

    total = '0;
    for (int g = 0; g < GROUPS; g++) begin
      total = total + group_sum[g];
    end
    score <= total;
  end

endmodule
