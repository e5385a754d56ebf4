// Correlation of one hypothesis histogram with the template, and the peak
// search over its 2,048 scores. We keep the peak, its two neighbours and
// the second peak, the largest score more than eight bins from the peak
// (cyclic distance).
module abq_acq_scan #(
    parameter int unsigned COUNT_W = 16,
    parameter int unsigned BIN_W   = 11,
    parameter int unsigned TAPS    = 16,
    parameter int unsigned TAP_W   = 8,
    parameter int unsigned SCORE_W = 28
) (
    input logic clk,
    input logic rst_n,

    input logic                                 clear,
    input logic signed [   TAPS-1:0][TAP_W-1:0] taps,
    input logic                                 bin_valid,
    input logic                                 bin_main,
    input logic        [COUNT_W-1:0]            bin_count,

    output logic                      done,
    output logic signed [SCORE_W-1:0] peak,
    output logic signed [SCORE_W-1:0] left,
    output logic signed [SCORE_W-1:0] right,
    output logic signed [SCORE_W-1:0] second,
    output logic        [  BIN_W-1:0] peak_bin
);

  localparam int unsigned GUARD = 8;
  localparam int unsigned LAG = GUARD + 1;
  localparam logic [BIN_W-1:0] LAST_BIN = '1;
  localparam logic [BIN_W-1:0] WRAP_START = LAST_BIN - BIN_W'(GUARD - 1);
  localparam int unsigned WRAP_W = $clog2(GUARD);
  localparam logic signed [SCORE_W-1:0] FLOOR = {1'b1, {(SCORE_W - 1) {1'b0}}};

  // Correlator
  logic signed [SCORE_W-1:0] score;
  logic score_valid;

  abq_acq_corr #(
      .COUNT_W(COUNT_W),
      .TAPS   (TAPS),
      .TAP_W  (TAP_W),
      .SCORE_W(SCORE_W)
  ) u_corr (
      .clk        (clk),
      .rst_n      (rst_n),
      .taps       (taps),
      .bin_valid  (bin_valid),
      .bin_main   (bin_main),
      .bin_count  (bin_count),
      .score_valid(score_valid),
      .score      (score)
  );

  // Score index
  logic [BIN_W-1:0] index;
  logic last;

  assign last = score_valid && index == LAST_BIN;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      index <= '0;
    end else if (score_valid) begin
      index <= index + 1'b1;
    end
  end

  // Scores nine bins back, for the best value ahead the peak's guard band
  logic signed [SCORE_W-1:0] history[LAG];
  logic [LAG-1:0] history_valid;
  logic [BIN_W-1:0] lagged_index;
  logic signed [SCORE_W-1:0] ahead_all;
  logic signed [SCORE_W-1:0] ahead_from[GUARD];
  logic signed [SCORE_W-1:0] ahead_all_now;
  logic signed [SCORE_W-1:0] ahead_from_now[GUARD];
  logic signed [SCORE_W-1:0] ahead_late_now;
  logic lagged_valid;

  assign lagged_valid = history_valid[LAG-1];
  assign lagged_index = index - BIN_W'(LAG);

  // Best lagged score from bin 0, and from each of bins 1 to 8 on. A peak
  // in bin 2040 + m leaves bins 0 to m within eight bins across the wrap,
  // so it takes the best from bin m + 1 on.
  always_comb begin
    ahead_all_now = ahead_all;
    if (score_valid && lagged_valid && history[LAG-1] > ahead_all) begin
      ahead_all_now = history[LAG-1];
    end
    for (int m = 0; m < GUARD; m++) begin
      ahead_from_now[m] = ahead_from[m];
      if (score_valid && lagged_valid && lagged_index > BIN_W'(m)
          && history[LAG-1] > ahead_from[m]) begin
        ahead_from_now[m] = history[LAG-1];
      end
    end
    ahead_late_now = ahead_from_now[WRAP_W'(index - WRAP_START)];
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      history_valid <= '0;
    end else if (score_valid) begin
      history_valid <= {history_valid[LAG-2:0], 1'b1};
    end
  end

  always_ff @(posedge clk) begin
    if (score_valid) begin
      history[0] <= score;
      for (int j = 1; j < LAG; j++) begin
        history[j] <= history[j-1];
      end
    end
  end

  // Peak search
  logic signed [SCORE_W-1:0] previous;
  logic signed [SCORE_W-1:0] first;
  logic signed [SCORE_W-1:0] ahead;
  logic signed [SCORE_W-1:0] behind;
  logic [BIN_W-1:0] distance;
  logic want_right;
  logic better;

  assign better   = score > peak;
  assign distance = index - peak_bin;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      done <= 1'b0;
      want_right <= 1'b0;
    end else begin
      done <= last;
      if (score_valid) begin
        want_right <= better;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (clear) begin
      peak <= FLOOR;
      ahead_all <= FLOOR;
      for (int m = 0; m < GUARD; m++) begin
        ahead_from[m] <= FLOOR;
      end
      behind <= FLOOR;
    end else if (score_valid) begin
      ahead_all  <= ahead_all_now;
      ahead_from <= ahead_from_now;
      previous   <= score;
      if (index == '0) begin
        first <= score;
      end

      if (better) begin
        peak <= score;
        peak_bin <= index;
        left <= previous;
        behind <= FLOOR;
        // A peak in the last eight bins leaves the first bins within eight out
        ahead <= index >= WRAP_START ? ahead_late_now : ahead_all_now;
      end else begin
        if (want_right) begin
          right <= score;
        end
        if (distance > BIN_W'(GUARD) && distance <= LAST_BIN - BIN_W'(GUARD)
            && score > behind) begin
          behind <= score;
        end
      end
    end

    // Neighbours across the wrap
    if (last) begin
      if (peak_bin == '0 && !better) begin
        left <= score;
      end
      if (better) begin
        left  <= previous;
        right <= first;
      end else if (peak_bin == LAST_BIN) begin
        right <= first;
      end
    end
  end

  assign second = ahead > behind ? ahead : behind;

endmodule
