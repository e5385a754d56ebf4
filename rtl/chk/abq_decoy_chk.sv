// Assertions on the decoy counters: the record path's fixed delay, the entry
// queue between the record side and the tap, the table port, the verdict's
// timing, and that a window grows only by whole frames that follow it
module abq_decoy_chk #(
    parameter int unsigned QUEUE_DEPTH = 8,
    parameter int unsigned FRAME_COUNT_W = 16,
    localparam int unsigned FILL_W = $clog2(QUEUE_DEPTH) + 1
) (
    input logic clk,
    input logic rst_n,

    // Record path
    input logic [abq_pkg::LANES-1:0] in_valid,
    input abq_pkg::record_t [abq_pkg::LANES-1:0] in_word,
    input logic in_frame_start,
    input logic in_run,
    input abq_pkg::decoy_cfg_t in_decoy_cfg,
    input logic [abq_pkg::LANES-1:0] out_valid,
    input abq_pkg::record_t [abq_pkg::LANES-1:0] out_word,
    input logic [abq_pkg::LANES-1:0] out_covered,
    input logic [abq_pkg::LANES-1:0][abq_pkg::DECOY_CLASS_W-1:0] out_slot_class,
    input logic out_frame_start,
    input logic out_run,
    input abq_pkg::decoy_cfg_t out_decoy_cfg,
    input logic busy,

    // Table port
    input logic [abq_pkg::LANES-1:0] lookup,
    input logic table_serve,

    // Queue and tap
    input logic push,
    input abq_decoy_pkg::entry_kind_e entry_kind,
    input logic entry_whole,
    input logic [abq_decoy_pkg::RECORD_COUNTS-1:0][FRAME_COUNT_W-1:0] entry_counts,
    input logic pop,
    input logic head_valid,
    input logic [FILL_W-1:0] fill,
    input logic tap_frame_start,
    input logic tap_run_end,

    // Judge
    input logic done_valid,
    input abq_decoy_pkg::entry_kind_e done_kind,
    input logic done_whole,
    input logic [abq_pkg::FRAME_W-1:0] done_number,
    input logic verdict_valid,
    input logic [abq_pkg::FRAME_W-1:0] verdict_next,
    input logic stage_add,
    input logic [abq_pkg::FRAME_W-1:0] stage_first,
    input logic [abq_decoy_pkg::WINDOW_FRAMES_W-1:0] window_frames,
    input logic [abq_pkg::FRAME_W-1:0] window_first,
    input logic add_now,
    input logic keep_track,

    // Result
    input logic release_result,
    input logic result_held,
    input logic done_pulse,
    input logic overrun_pulse,
    input logic [abq_pkg::FRAME_W-1:0] result_first,
    input logic [abq_decoy_pkg::WINDOW_FRAMES_W-1:0] result_frames
);
  import abq_pkg::*;
  import abq_decoy_pkg::*;

  // Two cycles out of reset, so that the record path's delay is defined
  logic [1:0] settled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled <= '0;
    end else begin
      settled <= {settled[0], 1'b1};
    end
  end

  record_delay :
  assert property (@(posedge clk) disable iff (!rst_n) settled[1] |-> out_valid == $past(
      in_valid, 2
  ) && out_frame_start == $past(
      in_frame_start, 2
  ) && out_run == $past(
      in_run, 2
  ) && out_decoy_cfg == $past(
      in_decoy_cfg, 2
  ))
  else $error("decoy: record path not delayed by two cycles");

  word_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled[1] && out_valid[0] |-> out_word[0] == $past(
      in_word[0], 2
  ))
  else $error("decoy: lane 0 word changed on its way");

  word_delay_second :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled[1] && out_valid[1] |-> out_word[1] == $past(
      in_word[1], 2
  ))
  else $error("decoy: lane 1 word changed on its way");

  busy_with_records :
  assert property (@(posedge clk) disable iff (!rst_n) settled[0] && !in_run && ($past(
      in_valid != '0
  ) || out_valid != '0) |-> busy)
  else $error("decoy: a record of a stopped run in the unit without busy");

  // Table port
  access_alone :
  assert property (@(posedge clk) disable iff (!rst_n) table_serve |-> lookup == '0)
  else $error("decoy: table access in a lookup cycle");

  // Entries and the tap
  queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      push |-> fill != FILL_W'(QUEUE_DEPTH) || (pop && head_valid))
  else $error("decoy: entry queue overflows");

  queue_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid)
  else $error("decoy: tap frame start or run end with no entry");

  tap_marks_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(tap_frame_start && tap_run_end))
  else $error("decoy: tap frame start and run end in one cycle");

  // A verdict must come before the last frame of its window is judged
  logic judged_any;
  logic [FRAME_W-1:0] last_judged;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      judged_any <= 1'b0;
    end else if (done_valid && done_kind == ENTRY_FRAME) begin
      judged_any  <= 1'b1;
      last_judged <= done_number;
    end
  end

  logic [FRAME_W-1:0] verdict_lead;

  assign verdict_lead = verdict_next - last_judged - FRAME_W'(2);

  verdict_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && judged_any |-> !verdict_lead[FRAME_W-1])
  else $error("decoy: verdict for frame %0d came after it was judged", verdict_next - 1'b1);

  // Only whole frames are accepted or gathered
  accept_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid && (add_now || keep_track) |-> done_kind == ENTRY_FRAME && done_whole)
  else $error("decoy: frame %0d accepted but not whole", done_number);

  // A window grows by the frames that follow it
  window_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_add && window_frames != '0 |-> stage_first == window_first + FRAME_W'(window_frames))
  else $error("decoy: window of frame %0d grows by frame %0d", window_first, stage_first);

  // Every record of a data input counts once, by class, in its frame
  localparam int unsigned TALLY_W = FRAME_COUNT_W + 1;

  logic [abq_decoy_pkg::RECORD_COUNTS-1:0][TALLY_W-1:0] tally;
  logic [abq_decoy_pkg::RECORD_COUNTS-1:0][TALLY_W-1:0] tally_next;
  logic tally_frame;
  logic tally_run;

  always_comb begin
    tally_next = tally;
    for (int lane = 0; lane < LANES; lane++) begin
      if (out_valid[lane] && !out_frame_start
          && out_word[lane][REC_INPUT_LSB+:INPUT_W] < INPUT_W'(NUM_DATA_INPUTS)) begin
        if (out_covered[lane]) begin
          tally_next[out_slot_class[lane]] = tally_next[out_slot_class[lane]] + 1'b1;
        end else begin
          tally_next[RECORD_UNCOVERED] = tally_next[RECORD_UNCOVERED] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tally <= '0;
      tally_frame <= 1'b0;
      tally_run <= 1'b0;
    end else begin
      tally_run <= out_run;
      if (out_frame_start) begin
        tally <= '0;
        tally_frame <= 1'b1;
      end else if (tally_run && !out_run) begin
        tally <= '0;
        tally_frame <= 1'b0;
      end else if (tally_frame) begin
        tally <= tally_next;
      end
    end
  end

  function automatic logic counts_match(
      input logic [abq_decoy_pkg::RECORD_COUNTS-1:0][FRAME_COUNT_W-1:0] counts,
      input logic [abq_decoy_pkg::RECORD_COUNTS-1:0][TALLY_W-1:0] expected);
    for (int index = 0; index < abq_decoy_pkg::RECORD_COUNTS; index++) begin
      if (TALLY_W'(counts[index]) != expected[index]) return 1'b0;
    end
    return 1'b1;
  endfunction

  records_counted_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      push && entry_kind == ENTRY_FRAME && entry_whole |-> counts_match(
      entry_counts, tally
  ))
  else $error("decoy: a whole frame's record counts differ from its records");

  // A result lies within the streak of whole frames it closed in
  localparam int unsigned STREAK_W = FRAME_W;

  logic [STREAK_W-1:0] streak;
  logic [FRAME_W-1:0] streak_last;
  logic [STREAK_W-1:0] streak_before;
  logic [FRAME_W-1:0] last_before;
  logic [STREAK_W-1:0] window_streak;
  logic [FRAME_W-1:0] window_last;
  logic judged_whole;
  logic stage_whole;

  assign judged_whole = done_valid && done_kind == ENTRY_FRAME && done_whole;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      streak <= '0;
      streak_last <= '0;
      stage_whole <= 1'b0;
    end else begin
      if (done_valid) begin
        streak <= judged_whole ? streak + 1'b1 : '0;
        if (judged_whole) streak_last <= done_number;
      end
      stage_whole <= judged_whole;
    end
    streak_before <= streak;
    last_before   <= streak_last;
    window_streak <= stage_whole ? streak : streak_before;
    window_last   <= stage_whole ? streak_last : last_before;
  end

  result_in_streak :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_pulse |-> result_frames != '0
      && result_first + FRAME_W'(result_frames) - 1'b1 <= window_last
      && result_first + FRAME_W'(window_streak) > window_last)
  else $error("decoy: result of frame %0d holds a frame that is not whole", result_first);

  // A result changes only when a window becomes it
  result_steady :
  assert property (@(posedge clk) disable iff (!rst_n) settled[0] && !done_pulse |-> $stable(
      result_first
  ) && $stable(
      result_frames
  ))
  else $error("decoy: result changed without DONE");

  result_not_over_held :
  assert property (@(posedge clk) disable iff (!rst_n) settled[0] && done_pulse |-> !$past(
      result_held
  ) || $past(
      release_result
  ))
  else $error("decoy: result replaced while held");

  done_or_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) !(done_pulse && overrun_pulse))
  else $error("decoy: DONE and OVERRUN together");

  held_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) done_pulse |-> result_held)
  else $error("decoy: DONE without a held result");

endmodule

bind abq_decoy abq_decoy_chk #(
    .QUEUE_DEPTH  (QUEUE_DEPTH),
    .FRAME_COUNT_W(FRAME_COUNT_W)
) u_abq_decoy_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .in_valid       (in.valid),
    .in_word        (in.word),
    .in_frame_start (in.frame_start),
    .in_run         (in.run),
    .in_decoy_cfg   (in.decoy_cfg),
    .out_valid      (out.valid),
    .out_word       (out.word),
    .out_covered    (out.covered),
    .out_slot_class (out.slot_class),
    .out_frame_start(out.frame_start),
    .out_run        (out.run),
    .out_decoy_cfg  (out.decoy_cfg),
    .busy           (ctl.busy),
    .lookup         (lookup),
    .table_serve    (u_table.serve),
    .push           (push),
    .entry_kind     (entry_kind),
    .entry_whole    (entry_whole),
    .entry_counts   (entry_counts),
    .pop            (pop),
    .head_valid     (head_valid),
    .fill           (fill),
    .tap_frame_start(tap.frame_start),
    .tap_run_end    (tap.run_end),
    .done_valid     (done_valid),
    .done_kind      (done_kind),
    .done_whole     (done_whole),
    .done_number    (done_number),
    .verdict_valid  (verdict.valid),
    .verdict_next   (verdict.next),
    .stage_add      (u_judge.stage_add),
    .stage_first    (u_judge.stage_first),
    .window_frames  (u_judge.window_frames),
    .window_first   (u_judge.window_first),
    .add_now        (u_judge.add_now),
    .keep_track     (u_judge.keep_track),
    .release_result (ctl.release_result),
    .result_held    (ctl.result_held),
    .done_pulse     (ctl.done_pulse),
    .overrun_pulse  (ctl.overrun_pulse),
    .result_first   (ctl.result_first),
    .result_frames  (result_frames)
);
