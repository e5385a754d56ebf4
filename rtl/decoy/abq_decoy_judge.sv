// Judge of the decoy counters. Whole frames are accepted alone with QUALIFY
// clear, or gathered into the tracking window in progress and accepted all
// at once when frame sync's good verdict names exactly that stretch. A
// second stage adds accepted frames to the decoy window, closes it, and
// turns a closed window into the held result or an overrun.
module abq_decoy_judge #(
    parameter int unsigned FRAME_COUNT_W = 16,
    parameter int unsigned COUNT_W = abq_pkg::DECOY_COUNTER_W,
    parameter int unsigned NUMBER_W = abq_pkg::FRAME_W
) (
    input logic clk,
    input logic rst_n,

    // Completed frame
    input logic done_valid,
    input abq_decoy_pkg::entry_kind_e done_kind,
    input logic done_whole,
    input logic done_reconfig,
    input logic done_qualify,
    input logic [abq_pkg::DECOY_FRAMES_W-1:0] done_frames,
    input logic [NUMBER_W-1:0] done_number,
    input logic [abq_pkg::DECOY_COUNTERS-1:0][FRAME_COUNT_W-1:0] done_counts,

    // Frame sync's verdict
    input logic                verdict_valid,
    input logic                verdict_good,
    input logic [NUMBER_W-1:0] verdict_first,
    input logic [NUMBER_W-1:0] verdict_next,

    // Result
    input  logic                                                   release_result,
    output logic [       abq_pkg::DECOY_COUNTERS-1:0][COUNT_W-1:0] result_counts,
    output logic [abq_decoy_pkg::WINDOW_FRAMES_W-1:0]              result_frames,
    output logic [                      NUMBER_W-1:0]              result_first,
    output logic                                                   result_held,
    output logic                                                   window_open,
    output logic [      abq_pkg::DECOY_COUNTER_W-1:0]              overrun,
    output logic                                                   done_pulse,
    output logic                                                   overrun_pulse
);
  import abq_pkg::*;
  import abq_decoy_pkg::*;

  localparam int unsigned TRACK_COUNT_W = FRAME_COUNT_W + TRACK_FRAMES_W;
  localparam int unsigned SUM_W = (COUNT_W > TRACK_COUNT_W ? COUNT_W : TRACK_COUNT_W) + 1;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  typedef logic [DECOY_COUNTERS-1:0][TRACK_COUNT_W-1:0] track_counts_t;

  // Verdict waiting for the last frame of its window
  logic held_verdict;
  logic held_good;
  logic [NUMBER_W-1:0] held_first;
  logic [NUMBER_W-1:0] held_next;

  // Tracking window in progress
  logic [TRACK_FRAMES_W-1:0] track_frames;
  logic [NUMBER_W-1:0] track_first;
  track_counts_t track_counts;

  // Tracking stage
  logic is_frame;
  logic verdict_here;
  logic track_full;
  logic track_fresh;
  track_counts_t grown_counts;
  logic [NUMBER_W-1:0] grown_first;
  logic [TRACK_FRAMES_W-1:0] grown_frames;

  assign is_frame = done_valid && done_kind == ENTRY_FRAME;
  assign verdict_here = held_verdict && held_next == done_number + 1'b1;
  assign track_full = track_frames == TRACK_FRAMES_W'(TRACK_FRAMES_MAX);
  assign track_fresh = track_frames == '0;
  assign grown_first = track_fresh ? done_number : track_first;
  assign grown_frames = track_frames + 1'b1;

  always_comb begin
    for (int index = 0; index < DECOY_COUNTERS; index++) begin
      grown_counts[index] = (track_fresh ? '0 : track_counts[index])
          + TRACK_COUNT_W'(done_counts[index]);
    end
  end

  // Decisions: add to the window, then close it
  logic add_now;
  logic close_now;
  logic keep_track;
  logic use_verdict;
  track_counts_t add_counts;
  logic [TRACK_FRAMES_W-1:0] add_frames;
  logic [NUMBER_W-1:0] add_first;

  always_comb begin
    add_now = 1'b0;
    close_now = 1'b0;
    keep_track = 1'b0;
    use_verdict = is_frame && verdict_here;
    add_counts = grown_counts;
    add_frames = grown_frames;
    add_first = grown_first;

    if (done_valid) begin
      if (done_kind != ENTRY_FRAME || !done_whole) begin
        close_now = done_kind != ENTRY_NONE || done_reconfig;
      end else if (!done_qualify) begin
        // A stretch left over from qualified frames goes with this frame
        add_now   = track_fresh;
        close_now = !track_fresh || done_reconfig;
        for (int index = 0; index < DECOY_COUNTERS; index++) begin
          add_counts[index] = TRACK_COUNT_W'(done_counts[index]);
        end
        add_frames = TRACK_FRAMES_W'(1);
        add_first  = done_number;
      end else if (track_full) begin
        close_now = 1'b1;
      end else if (verdict_here) begin
        add_now   = held_good && grown_first == held_first;
        close_now = !add_now || done_reconfig;
      end else begin
        keep_track = !done_reconfig;
        close_now  = done_reconfig;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_verdict <= 1'b0;
    end else if (verdict_valid) begin
      held_verdict <= 1'b1;
    end else if (use_verdict) begin
      held_verdict <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (verdict_valid) begin
      held_good  <= verdict_good;
      held_first <= verdict_first;
      held_next  <= verdict_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_frames <= '0;
    end else if (done_valid) begin
      track_frames <= keep_track ? grown_frames : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (done_valid && keep_track) begin
      track_first  <= grown_first;
      track_counts <= grown_counts;
    end
  end

  // Window stage
  logic stage_valid;
  logic stage_add;
  logic stage_close;
  track_counts_t stage_counts;
  logic [TRACK_FRAMES_W-1:0] stage_frames;
  logic [NUMBER_W-1:0] stage_first;
  logic [DECOY_FRAMES_W-1:0] stage_target;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
      stage_add   <= 1'b0;
      stage_close <= 1'b0;
    end else begin
      stage_valid <= done_valid;
      stage_add   <= done_valid && add_now;
      stage_close <= done_valid && close_now;
    end
  end

  always_ff @(posedge clk) begin
    if (done_valid) begin
      stage_counts <= add_counts;
      stage_frames <= add_frames;
      stage_first  <= add_first;
      stage_target <= done_frames == '0 ? DECOY_FRAMES_W'(1) : done_frames;
    end
  end

  // Decoy window
  logic [DECOY_COUNTERS-1:0][COUNT_W-1:0] window_counts;
  logic [WINDOW_FRAMES_W-1:0] window_frames;
  logic [NUMBER_W-1:0] window_first;
  logic [DECOY_COUNTERS-1:0][COUNT_W-1:0] sum_counts;
  logic [WINDOW_FRAMES_W-1:0] sum_frames;
  logic [NUMBER_W-1:0] sum_first;
  logic reached;
  logic closing;
  logic taken;
  logic lost;
  logic held_kept;

  always_comb begin
    for (int index = 0; index < DECOY_COUNTERS; index++) begin
      logic [SUM_W-1:0] sum;
      sum = SUM_W'(window_counts[index]) + SUM_W'(stage_add ? stage_counts[index] : '0);
      sum_counts[index] = sum > SUM_W'(COUNT_MAX) ? COUNT_MAX : sum[COUNT_W-1:0];
    end
  end

  assign sum_frames = window_frames + (stage_add ? WINDOW_FRAMES_W'(stage_frames) : '0);
  assign sum_first = window_frames == '0 ? stage_first : window_first;
  assign reached = stage_add && sum_frames >= WINDOW_FRAMES_W'(stage_target);
  assign closing = stage_valid && (stage_close || reached);

  // A release in the closing cycle frees the old result first
  assign held_kept = result_held && !release_result;
  assign taken = closing && sum_frames != '0 && !held_kept;
  assign lost = closing && sum_frames != '0 && held_kept;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_frames <= '0;
      window_first  <= '0;
      window_counts <= '0;
    end else if (closing) begin
      window_frames <= '0;
      window_first  <= '0;
      window_counts <= '0;
    end else if (stage_add) begin
      window_frames <= sum_frames;
      window_first  <= sum_first;
      window_counts <= sum_counts;
    end
  end

  // Result
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_counts <= '0;
      result_frames <= '0;
      result_first <= '0;
      result_held <= 1'b0;
      overrun <= '0;
      done_pulse <= 1'b0;
      overrun_pulse <= 1'b0;
    end else begin
      result_held <= held_kept || taken;
      done_pulse <= taken;
      overrun_pulse <= lost;
      if (taken) begin
        result_counts <= sum_counts;
        result_frames <= sum_frames;
        result_first  <= sum_first;
      end
      if (lost && overrun != '1) begin
        overrun <= overrun + 1'b1;
      end
    end
  end

  assign window_open = window_frames != '0;

endmodule
