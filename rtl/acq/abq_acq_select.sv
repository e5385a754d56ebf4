// Winner of the hypotheses offered one per cycle, kept across passes until
// restart, and the contrast test on it
module abq_acq_select #(
    parameter int unsigned SCORE_W  = 28,
    parameter int unsigned BIN_W    = 11,
    parameter int unsigned OFFSET_W = 11,
    parameter int unsigned FIXED_W  = 82
) (
    input logic clk,
    input logic rst_n,

    input logic restart,

    // Candidate
    input logic                          offer,
    input logic signed    [ SCORE_W-1:0] offer_peak,
    input logic signed    [ SCORE_W-1:0] offer_left,
    input logic signed    [ SCORE_W-1:0] offer_right,
    input logic signed    [ SCORE_W-1:0] offer_second,
    input logic           [   BIN_W-1:0] offer_bin,
    input logic signed    [OFFSET_W-1:0] offer_offset,
    input logic           [ FIXED_W-1:0] offer_epoch,
    input abq_pkg::time_t                offer_mid,

    // Test settings
    input logic [ 7:0] ratio,
    input logic [15:0] min_peak,

    output logic signed    [ SCORE_W-1:0] best_peak,
    output logic signed    [ SCORE_W-1:0] best_left,
    output logic signed    [ SCORE_W-1:0] best_right,
    output logic           [   BIN_W-1:0] best_bin,
    output logic signed    [OFFSET_W-1:0] best_offset,
    output logic           [ FIXED_W-1:0] best_epoch,
    output abq_pkg::time_t                best_mid,
    output logic                          test_ok
);

  localparam int unsigned RATIO_W = SCORE_W + 9;

  logic signed [SCORE_W-1:0] best_second;
  logic have_best;
  logic better;

  assign better = offer && (!have_best || offer_peak > best_peak);

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      have_best <= 1'b0;
    end else if (better) begin
      have_best <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (better) begin
      best_peak <= offer_peak;
      best_left <= offer_left;
      best_right <= offer_right;
      best_second <= offer_second;
      best_bin <= offer_bin;
      best_offset <= offer_offset;
      best_epoch <= offer_epoch;
      best_mid <= offer_mid;
    end
  end

  // Contrast test: peak > 0, peak >= MIN_PEAK and 16 x peak >= RATIO x second
  logic signed [RATIO_W-1:0] peak_scaled;
  logic signed [RATIO_W-1:0] second_scaled;
  logic test_pass;

  assign peak_scaled = RATIO_W'(best_peak) <<< 4;
  assign second_scaled = best_second * $signed({1'b0, ratio});
  assign test_pass = best_peak > 0 && best_peak >= SCORE_W'($signed(
      {1'b0, min_peak}
  )) && peak_scaled >= second_scaled;

  // Registered, so the multiply stays off the state decode. The winner
  // settles in the last offer cycle, at least one cycle before a read.
  always_ff @(posedge clk) begin
    test_ok <= test_pass;
  end

endmodule
