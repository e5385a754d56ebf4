// Frame tracking of the frame sync. Every counted record adds the marker
// weights at its slot in frame and at the four slots around it to the sums of
// offsets 0, -1, +1, -2 and +2, and the records in the marker are counted.
// At the end of each window of frames the best side must clear offset 0 and
// the other side by a margin of at least 4 and 2 sqrt(count), and its lead
// over offset 0 must reach the minimum peak scaled to the window. The far
// offset of that side is taken when it clears the near one, and an offset 0
// below the scaled minimum makes a bad window.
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
    input logic [FRAME_W-1:0]           frame_number,

    input logic [MARKER_LEN_W-1:0] marker_len,
    input logic [  MARKER_MAX-1:0] marker,
    input logic [             7:0] window,
    input logic [             7:0] accumulate,
    input logic [            15:0] min_peak,

    output logic window_done,
    output logic window_bad,
    output logic window_slip,
    output logic window_minus,
    output logic window_two,

    // Frame numbers of the window judged, held until the next one
    output logic [FRAME_W-1:0] window_first,
    output logic [FRAME_W-1:0] window_next
);

  // Two dark counts at least before any lead counts
  localparam int unsigned LEAD_MIN = 4;

  // The margin follows a count of up to 2^32 - 1: 2 sqrt(count) < 2^17 + 1
  localparam int unsigned MARGIN_W = 18;
  localparam int unsigned SQUARE_W = 2 * MARGIN_W;

  typedef logic signed [1:0] weight_t;
  typedef logic signed [TRACK_W-1:0] sum_t;
  typedef logic [TRACK_W-1:0] count_t;
  typedef logic signed [TRACK_W:0] lead_t;
  localparam int unsigned SCALED_W = TRACK_W + 10;
  typedef logic signed [SCALED_W-1:0] scaled_t;
  typedef logic [MARGIN_W-1:0] margin_t;
  typedef logic [SQUARE_W-1:0] square_t;
  localparam square_t SQUARE_MIN = square_t'(LEAD_MIN * LEAD_MIN);
  localparam square_t SQUARE_NEXT = square_t'(LEAD_MIN * LEAD_MIN + 2 * LEAD_MIN + 1);

  function automatic weight_t weight_at(input logic [SLOT_W+1:0] slot,
                                        input logic [MARKER_LEN_W-1:0] length,
                                        input logic [MARKER_MAX-1:0] bits);
    if (slot >= (SLOT_W + 2)'(length)) begin
      return 2'sd0;
    end
    return bits[slot[$clog2(MARKER_MAX)-1:0]] ? 2'sd1 : -2'sd1;
  endfunction

  // Weights: slot s moves to s + k under offset d - k
  localparam logic [SLOT_W+1:0] SLOT_NEAR = (SLOT_W + 2)'(1);
  localparam logic [SLOT_W+1:0] SLOT_FAR = (SLOT_W + 2)'(2);

  weight_t [LANES-1:0] weight_zero;
  weight_t [LANES-1:0] weight_minus;
  weight_t [LANES-1:0] weight_plus;
  weight_t [LANES-1:0] weight_minus_two;
  weight_t [LANES-1:0] weight_plus_two;
  logic    [LANES-1:0] weight_marked;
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

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      automatic logic [SLOT_W+1:0] slot = (SLOT_W + 2)'(hit_slot[lane]);
      if (hit_valid[lane]) begin
        weight_zero[lane]      <= weight_at(slot, marker_len, marker);
        weight_minus[lane]     <= weight_at(slot + SLOT_NEAR, marker_len, marker);
        weight_minus_two[lane] <= weight_at(slot + SLOT_FAR, marker_len, marker);
        weight_plus[lane]      <= slot < SLOT_NEAR ? 2'sd0 : weight_at(slot - SLOT_NEAR, marker_len, marker);
        weight_plus_two[lane]  <= slot < SLOT_FAR ? 2'sd0 : weight_at(slot - SLOT_FAR, marker_len, marker);
        weight_marked[lane]    <= slot < (SLOT_W + 2)'(marker_len);
      end else begin
        weight_zero[lane]      <= 2'sd0;
        weight_minus[lane]     <= 2'sd0;
        weight_minus_two[lane] <= 2'sd0;
        weight_plus[lane]      <= 2'sd0;
        weight_plus_two[lane]  <= 2'sd0;
        weight_marked[lane]    <= 1'b0;
      end
    end
  end

  // Window sums and the count of records in the marker
  sum_t       sum_zero;
  sum_t       sum_minus;
  sum_t       sum_plus;
  sum_t       sum_minus_two;
  sum_t       sum_plus_two;
  count_t     count;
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
      sum_zero      <= '0;
      sum_minus     <= '0;
      sum_plus      <= '0;
      sum_minus_two <= '0;
      sum_plus_two  <= '0;
      count         <= '0;
    end else if (weight_valid) begin
      sum_zero      <= sum_zero + sum_t'(weight_zero[0]) + sum_t'(weight_zero[1]);
      sum_minus     <= sum_minus + sum_t'(weight_minus[0]) + sum_t'(weight_minus[1]);
      sum_plus      <= sum_plus + sum_t'(weight_plus[0]) + sum_t'(weight_plus[1]);
      sum_minus_two <= sum_minus_two + sum_t'(weight_minus_two[0]) + sum_t'(weight_minus_two[1]);
      sum_plus_two  <= sum_plus_two + sum_t'(weight_plus_two[0]) + sum_t'(weight_plus_two[1]);
      count         <= count + count_t'(weight_marked[0]) + count_t'(weight_marked[1]);
    end
  end

  // Frame numbers of the open window. While tracking is off we follow
  // every frame start, so the first window starts at the realignment frame
  // start, the one that switched tracking on. Later windows start at the
  // frame start that closed the one before.
  logic [FRAME_W-1:0] frame_seen;
  logic [FRAME_W-1:0] open_first;

  always_ff @(posedge clk) begin
    if (frame_start) begin
      frame_seen <= frame_number;
    end
    if (!enable) begin
      open_first <= frame_number;
    end else if (window_end) begin
      open_first <= frame_seen;
    end
  end

  // Margin: the least M >= 4 with M^2 >= 4 x count, one cycle behind count.
  //
  // We step M by at most one per cycle instead of taking a square root at the
  // window end. From M = 4 up, (M + 1)^2 - M^2 >= 9 exceeds the 8 that two
  // records a cycle add to 4 x count, so one step always catches up. The
  // window's margin is ready in the cycle after its end, and the new window
  // starts again from 4 in the cycle after that, when its count is still 0.
  logic    judge_valid;
  margin_t margin;
  square_t margin_square;
  square_t next_square;
  logic    margin_short;

  assign margin_short = SQUARE_W'({count, 2'b00}) > margin_square;

  always_ff @(posedge clk) begin
    if (!rst_n || !enable || judge_valid) begin
      margin        <= margin_t'(LEAD_MIN);
      margin_square <= SQUARE_MIN;
      next_square   <= SQUARE_NEXT;
    end else if (margin_short) begin
      margin        <= margin + 1'b1;
      margin_square <= next_square;
      next_square   <= next_square + square_t'({margin, 1'b0}) + square_t'(3);
    end
  end

  // Side bests and far leads, in the window-end cycle
  lead_t judge_zero;
  lead_t judge_side_minus;
  lead_t judge_side_plus;
  lead_t judge_far_minus;
  lead_t judge_far_plus;
  lead_t far_minus;
  lead_t far_plus;

  assign far_minus = lead_t'(sum_minus_two) - lead_t'(sum_minus);
  assign far_plus  = lead_t'(sum_plus_two) - lead_t'(sum_plus);

  logic [FRAME_W-1:0] judge_first;
  logic [FRAME_W-1:0] judge_next;

  always_ff @(posedge clk) begin
    if (window_end) begin
      judge_first      <= open_first;
      judge_next       <= frame_seen;
      judge_zero       <= lead_t'(sum_zero);
      judge_side_minus <= far_minus > 0 ? lead_t'(sum_minus_two) : lead_t'(sum_minus);
      judge_side_plus  <= far_plus > 0 ? lead_t'(sum_plus_two) : lead_t'(sum_plus);
      judge_far_minus  <= far_minus;
      judge_far_plus   <= far_plus;
    end
  end

  // Leads, scaled by ACCUMULATE against the minimum peak scaled by WINDOW
  logic           scale_valid;
  margin_t        scale_margin;
  lead_t          minus_over_zero;
  lead_t          minus_over_plus;
  lead_t          plus_over_zero;
  lead_t          plus_over_minus;
  lead_t          scale_far_minus;
  lead_t          scale_far_plus;
  scaled_t        scaled_zero;
  scaled_t        scaled_minus_lead;
  scaled_t        scaled_plus_lead;
  scaled_t        threshold;
  logic    [15:0] threshold_peak;
  logic    [ 7:0] threshold_frames;
  logic    [ 7:0] accumulate_frames;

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

  logic [FRAME_W-1:0] scale_first;
  logic [FRAME_W-1:0] scale_next;

  always_ff @(posedge clk) begin
    if (judge_valid) begin
      scale_margin <= margin;
      scale_first  <= judge_first;
      scale_next   <= judge_next;
    end
    minus_over_zero <= judge_side_minus - judge_zero;
    minus_over_plus <= judge_side_minus - judge_side_plus;
    plus_over_zero <= judge_side_plus - judge_zero;
    plus_over_minus <= judge_side_plus - judge_side_minus;
    scale_far_minus <= judge_far_minus;
    scale_far_plus <= judge_far_plus;
    scaled_zero <= scaled_t'(judge_zero) * $signed({1'b0, accumulate_frames});
    scaled_minus_lead <= (scaled_t'(judge_side_minus) - scaled_t'(judge_zero)) * $signed(
        {1'b0, accumulate_frames}
    );
    scaled_plus_lead <= (scaled_t'(judge_side_plus) - scaled_t'(judge_zero)) * $signed(
        {1'b0, accumulate_frames}
    );
    threshold_peak <= min_peak;
    threshold_frames <= window_frames;
  end

  // We register MIN_PEAK and WINDOW as they arrive and multiply them in the
  // decision cycle, so the multiply does not sit behind the ports
  assign threshold = scaled_t'({1'b0, threshold_peak} * {1'b0, threshold_frames});

  // Decision: a clear lead is positive, so at most one side wins
  lead_t margin_lead;
  logic  minus_wins;
  logic  plus_wins;
  logic  slip_now;

  assign margin_lead = lead_t'(scale_margin);
  assign minus_wins = minus_over_zero >= margin_lead && minus_over_plus >= margin_lead
                   && scaled_minus_lead >= threshold;
  assign plus_wins = plus_over_zero >= margin_lead && plus_over_minus >= margin_lead
                  && scaled_plus_lead >= threshold;
  assign slip_now = minus_wins || plus_wins;

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      window_done  <= 1'b0;
      window_bad   <= 1'b0;
      window_slip  <= 1'b0;
      window_minus <= 1'b0;
      window_two   <= 1'b0;
    end else begin
      window_done  <= scale_valid;
      window_slip  <= scale_valid && slip_now;
      window_minus <= minus_wins;
      window_two   <= minus_wins ? scale_far_minus >= margin_lead : scale_far_plus >= margin_lead;
      window_bad   <= scale_valid && !slip_now && scaled_zero < threshold;
    end
  end

  always_ff @(posedge clk) begin
    if (scale_valid) begin
      window_first <= scale_first;
      window_next  <= scale_next;
    end
  end

endmodule
