// Harness of the decoy counters' judge alone. The completed frames come
// free, in the order the record side hands them on (a run opens with an
// entry that closes no frame, its frames follow with consecutive numbers,
// and the end of the run closes it), and the verdicts and releases are free.
// The harness follows the streak of whole frames and the last verdict.
module abq_decoy_judge_formal #(
    parameter int unsigned NUMBER_W = 6
) (
    input logic clk,
    input logic done_valid,
    input abq_decoy_pkg::entry_kind_e done_kind,
    input logic done_whole,
    input logic done_reconfig,
    input logic done_qualify,
    input logic [abq_pkg::DECOY_FRAMES_W-1:0] done_frames,
    input logic [NUMBER_W-1:0] done_number,
    input logic verdict_valid,
    input logic verdict_good,
    input logic [NUMBER_W-1:0] verdict_first,
    input logic [NUMBER_W-1:0] verdict_next,
    input logic release_result
);
  import abq_pkg::*;
  import abq_decoy_pkg::*;

  localparam int unsigned FRAME_COUNT_W = 1;
  localparam int unsigned COUNT_W = 1;
  localparam int unsigned STREAK_W = NUMBER_W + 1;

  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  logic [DECOY_COUNTERS-1:0][COUNT_W-1:0] result_counts;
  logic [WINDOW_FRAMES_W-1:0] result_frames;
  logic [NUMBER_W-1:0] result_first;
  logic result_held;
  logic window_open;
  logic [DECOY_COUNTER_W-1:0] overrun;
  logic done_pulse;
  logic overrun_pulse;

  abq_decoy_judge #(
      .FRAME_COUNT_W(FRAME_COUNT_W),
      .COUNT_W      (COUNT_W),
      .NUMBER_W     (NUMBER_W)
  ) u_judge (
      .clk           (clk),
      .rst_n         (rst_n),
      .done_valid    (done_valid),
      .done_kind     (done_kind),
      .done_whole    (done_whole),
      .done_reconfig (done_reconfig),
      .done_qualify  (done_qualify),
      .done_frames   (done_frames),
      .done_number   (done_number),
      .done_counts   ('0),
      .verdict_valid (verdict_valid),
      .verdict_good  (verdict_good),
      .verdict_first (verdict_first),
      .verdict_next  (verdict_next),
      .release_result(release_result),
      .result_counts (result_counts),
      .result_frames (result_frames),
      .result_first  (result_first),
      .result_held   (result_held),
      .window_open   (window_open),
      .overrun       (overrun),
      .done_pulse    (done_pulse),
      .overrun_pulse (overrun_pulse)
  );

  // The order of entries
  logic in_run = 1'b0;
  logic numbered = 1'b0;
  logic [NUMBER_W-1:0] last_number = '0;

  always_ff @(posedge clk) begin
    if (done_valid) begin
      if (done_kind == ENTRY_NONE) in_run <= 1'b1;
      if (done_kind == ENTRY_END) in_run <= 1'b0;
      if (done_kind == ENTRY_FRAME) begin
        numbered <= 1'b1;
        last_number <= done_number;
      end
    end
  end

  logic following;

  always_ff @(posedge clk) begin
    if (done_valid) following <= done_kind == ENTRY_FRAME;
    if (!rst_n) following <= 1'b0;
  end

  always_comb begin
    if (!rst_n) assume (!done_valid);
    if (done_valid) begin
      assume (done_kind != 2'd3);
      if (done_kind == ENTRY_NONE) assume (!in_run);
      if (done_kind == ENTRY_FRAME) begin
        assume (in_run);
        if (following)
          assume (done_number == last_number + 1'b1);
          else if (numbered) assume (done_number > last_number);
      end
      if (done_kind != ENTRY_FRAME) assume (!done_whole);
    end
    assume (done_frames < DECOY_FRAMES_W'(4));
    assume (done_number < {NUMBER_W{1'b1}} - NUMBER_W'(2));
  end

  // Streak of whole frames judged in a row, and its last frame
  logic [STREAK_W-1:0] streak = '0;
  logic [NUMBER_W-1:0] streak_last = '0;
  logic [STREAK_W-1:0] streak_before;
  logic [NUMBER_W-1:0] last_before;
  logic [STREAK_W-1:0] window_streak;
  logic [NUMBER_W-1:0] window_last;
  logic judged_whole;
  logic stage_whole = 1'b0;

  assign judged_whole = done_valid && done_kind == ENTRY_FRAME && done_whole;

  always_ff @(posedge clk) begin
    if (done_valid) begin
      streak <= judged_whole ? streak + 1'b1 : '0;
      if (judged_whole) streak_last <= done_number;
    end
    stage_whole   <= judged_whole;
    streak_before <= streak;
    last_before   <= streak_last;
    window_streak <= stage_whole ? streak : streak_before;
    window_last   <= stage_whole ? streak_last : last_before;
  end

  // The last verdict, as it stood when the frame was judged
  logic held_valid = 1'b0;
  logic held_good;
  logic [NUMBER_W-1:0] held_first;
  logic [NUMBER_W-1:0] held_next;
  logic stage_good;
  logic [NUMBER_W-1:0] stage_verdict_first;
  logic [NUMBER_W-1:0] stage_verdict_next;
  logic stage_qualify;

  always_ff @(posedge clk) begin
    if (verdict_valid) begin
      held_valid <= 1'b1;
      held_good  <= verdict_good;
      held_first <= verdict_first;
      held_next  <= verdict_next;
    end
    stage_good <= held_valid && held_good;
    stage_verdict_first <= held_first;
    stage_verdict_next <= held_next;
    stage_qualify <= done_qualify;
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // A result lies within the streak of whole frames it closed in
      if (done_pulse) begin
        assert (result_frames != '0);
        assert (result_first + NUMBER_W'(result_frames) - 1'b1 <= window_last);
        assert (STREAK_W'(result_first) + window_streak > STREAK_W'(window_last));
      end

      // Qualified frames join a window only as the stretch that the last
      // verdict names as good
      if (u_judge.stage_add && stage_qualify) begin
        assert (stage_good);
        assert (u_judge.stage_first == stage_verdict_first);
        assert (u_judge.stage_first + NUMBER_W'(u_judge.stage_frames) == stage_verdict_next);
      end

      // A window grows by the frames that follow it
      if (u_judge.stage_add && u_judge.window_frames != '0) begin
        assert (u_judge.stage_first == u_judge.window_first + NUMBER_W'(u_judge.window_frames));
      end
    end
  end

endmodule
