// Frame tracking of the frame sync. While enabled, every counted record
// adds its marker weight at its own slot in frame to the sum of offset 0,
// and the weights at the slots next to it to the sums of offsets -1 and +1.
// At the end of each window of frames the three sums are judged against the
// minimum peak scaled to the window: a neighbour that beats offset 0 by that
// much, and by at least four counts, asks for a slip, and an offset 0 below
// it makes a bad window.
module abq_fsync_track
  import abq_pkg::*;
  import abq_fsync_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                         enable,
    input logic [LANES-1:0]             hit_valid,
    input logic [LANES-1:0][SLOT_W-1:0] hit_slot,
    input logic                         frame_start,

    input logic [MARKER_LEN_W-1:0] marker_len,
    input logic [  MARKER_MAX-1:0] marker,
    input logic [             7:0] window,
    input logic [             7:0] accumulate,
    input logic [            15:0] min_peak,

    output logic window_done,
    output logic window_bad,
    output logic window_slip,
    output logic window_minus
);

  // One dark count can lead by two, so a slip needs two such counts at least
  localparam int unsigned LEAD_MIN = 4;

  typedef logic signed [1:0] weight_t;
  typedef logic signed [TRACK_W-1:0] sum_t;
  localparam int unsigned SCALED_W = TRACK_W + 9;
  typedef logic signed [SCALED_W-1:0] scaled_t;

  function automatic weight_t weight_at(input logic [SLOT_W:0] slot,
                                        input logic [MARKER_LEN_W-1:0] length,
                                        input logic [MARKER_MAX-1:0] bits);
    if (slot >= (SLOT_W + 1)'(length)) begin
      return 2'sd0;
    end
    return bits[slot[$clog2(MARKER_MAX)-1:0]] ? 2'sd1 : -2'sd1;
  endfunction

  // Weights
  weight_t [LANES-1:0] weight_zero;
  weight_t [LANES-1:0] weight_minus;
  weight_t [LANES-1:0] weight_plus;
  logic                weight_frame;
  logic                weight_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      weight_valid <= 1'b0;
      weight_frame <= 1'b0;
    end else begin
      weight_valid <= |hit_valid;
      weight_frame <= frame_start;
    end
  end

  // Slot s moves to s + 1 under offset d - 1 and to s - 1 under d + 1
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      automatic logic [SLOT_W:0] slot = (SLOT_W + 1)'(hit_slot[lane]);
      if (hit_valid[lane]) begin
        weight_zero[lane]  <= weight_at(slot, marker_len, marker);
        weight_minus[lane] <= weight_at(slot + 1'b1, marker_len, marker);
        weight_plus[lane]  <= slot == '0 ? 2'sd0 : weight_at(slot - 1'b1, marker_len, marker);
      end else begin
        weight_zero[lane]  <= 2'sd0;
        weight_minus[lane] <= 2'sd0;
        weight_plus[lane]  <= 2'sd0;
      end
    end
  end

  // Window sums
  sum_t       sum_zero;
  sum_t       sum_minus;
  sum_t       sum_plus;
  logic [7:0] frames;
  logic [7:0] window_frames;
  logic       window_end;

  assign window_frames = window == '0 ? 8'd1 : window;
  assign window_end = weight_frame && frames >= window_frames - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      frames <= '0;
    end else if (weight_frame) begin
      frames <= window_end ? '0 : frames + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !enable || window_end) begin
      sum_zero  <= '0;
      sum_minus <= '0;
      sum_plus  <= '0;
    end else if (weight_valid) begin
      sum_zero  <= sum_zero + sum_t'(weight_zero[0]) + sum_t'(weight_zero[1]);
      sum_minus <= sum_minus + sum_t'(weight_minus[0]) + sum_t'(weight_minus[1]);
      sum_plus  <= sum_plus + sum_t'(weight_plus[0]) + sum_t'(weight_plus[1]);
    end
  end

  // Judge: scale the sums by ACCUMULATE and the minimum peak by WINDOW
  logic          judge_valid;
  sum_t          judge_zero;
  sum_t          judge_minus;
  sum_t          judge_plus;
  logic          scale_valid;
  scaled_t       scaled_zero;
  scaled_t       scaled_minus_lead;
  scaled_t       scaled_plus_lead;
  scaled_t       threshold;
  logic          minus_wins;
  logic          plus_wins;
  logic          minus_ahead;
  logic          plus_ahead;
  logic          minus_clear;
  logic          plus_clear;
  logic    [7:0] accumulate_frames;

  assign accumulate_frames = accumulate == '0 ? 8'd1 : accumulate;

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      judge_valid <= 1'b0;
      scale_valid <= 1'b0;
    end else begin
      judge_valid <= window_end;
      scale_valid <= judge_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (window_end) begin
      judge_zero  <= sum_zero;
      judge_minus <= sum_minus;
      judge_plus  <= sum_plus;
    end
    scaled_zero <= scaled_t'(judge_zero) * $signed({1'b0, accumulate_frames});
    scaled_minus_lead <= (scaled_t'(judge_minus) - scaled_t'(judge_zero)) * $signed(
        {1'b0, accumulate_frames}
    );
    scaled_plus_lead <= (scaled_t'(judge_plus) - scaled_t'(judge_zero)) * $signed(
        {1'b0, accumulate_frames}
    );
    threshold <= scaled_t'({1'b0, min_peak} * {1'b0, window_frames});
    minus_ahead <= judge_minus > judge_zero;
    plus_ahead <= judge_plus > judge_zero;
    minus_clear <= judge_minus - judge_zero >= sum_t'(LEAD_MIN);
    plus_clear <= judge_plus - judge_zero >= sum_t'(LEAD_MIN);
  end

  assign minus_wins = minus_ahead && minus_clear && scaled_minus_lead >= threshold;
  assign plus_wins  = plus_ahead && plus_clear && scaled_plus_lead >= threshold;

  // Equal leads on both sides give no direction, so they do not slip
  logic slip_now;

  assign slip_now = (minus_wins || plus_wins)
                 && !(minus_wins && plus_wins && scaled_minus_lead == scaled_plus_lead);

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      window_done  <= 1'b0;
      window_bad   <= 1'b0;
      window_slip  <= 1'b0;
      window_minus <= 1'b0;
    end else begin
      window_done  <= scale_valid;
      window_slip  <= scale_valid && slip_now;
      window_minus <= minus_wins && (!plus_wins || scaled_minus_lead > scaled_plus_lead);
      window_bad   <= scale_valid && !slip_now && scaled_zero < threshold;
    end
  end

endmodule
