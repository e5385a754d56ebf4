// Checker of the frame sync: offset and status pulses, window verdicts,
// histogram access rules and the bounds on scans and busy time
module abq_frame_sync_chk (
    input logic clk,
    input logic rst_n,

    input logic                              enable,
    input logic [                       7:0] frames_limit,
    input logic [                       7:0] accumulate,
    input logic [abq_pkg::PILOT_INDEX_W-1:0] len_pilots_m1,
    input logic                              arm,
    input logic [       abq_pkg::SLOT_W-1:0] arm_offset,
    input logic                              locked,
    input logic                              busy,
    input logic                              lock_pulse,
    input logic                              miss_pulse,
    input logic                              slip_pulse,
    input logic [       abq_pkg::SLOT_W-1:0] offset_active,

    // Frame starts on the record interface
    input logic                        rec_frame_start,
    input logic [abq_pkg::FRAME_W-1:0] rec_frame_number,

    // Verdicts
    input logic                        verdict_valid,
    input logic [                 1:0] verdict_kind,
    input logic [abq_pkg::FRAME_W-1:0] verdict_first,
    input logic [abq_pkg::FRAME_W-1:0] verdict_next,
    input logic                        tracking,

    // Tracking
    input logic                                track_window_end,
    input logic                                track_judge_valid,
    input logic [abq_fsync_pkg::TRACK_W-1:0] track_count,
    input logic [                      17:0] track_margin,

    // Histogram
    input logic                                       hist_accumulate,
    input logic                                       hist_clear,
    input logic                                       clear_busy,
    input logic                                       hist_idle,
    input logic [15:0]                                drops_owed,
    input logic                                       drop_pulse,
    input logic [ 1:0]                                pop,
    input logic [ 1:0][abq_fsync_pkg::BANK_SEL_W-1:0] head_bank,
    input logic [ 3:0]                                queue_count,

    // Correlator
    input logic read_en,
    input logic read_marked,
    input logic result_reload,
    input logic results_waiting,
    input logic scan_start,
    input logic scan_busy,

    // Correlator lane accumulators
    input logic sum_valid,
    input logic sum_first,
    input logic [abq_fsync_pkg::CORR_LANES-1:0][abq_fsync_pkg::TREE_W-1:0] lane_sum,
    input abq_fsync_pkg::score_t [abq_fsync_pkg::CORR_LANES-1:0] accumulator,
    input abq_fsync_pkg::score_t [abq_fsync_pkg::CORR_LANES-1:0] sweep_score
);
  import abq_pkg::*;
  import abq_fsync_pkg::*;

  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned CLEAR_CYCLES = BANK_DEPTH + 4;
  localparam int unsigned DRAIN_CYCLES = 4 * QUEUE_DEPTH + 8;
  localparam int unsigned SCAN_CYCLES = 4096 * 65 + 64;
  localparam int unsigned BUSY_BOUND = CLEAR_CYCLES + DRAIN_CYCLES + SCAN_CYCLES + 8;

  // Properties that look back or ahead start one cycle after a reset
  logic out_of_reset;

  abq_chk_reset u_reset (
      .clk         (clk),
      .rst_n       (rst_n),
      .out_of_reset(out_of_reset)
  );

  // Settings of the acquisition, taken at its clear. A change of LEN starts
  // a new one, and until its clear the offsets found under the old LEN are
  // still armed and slipped modulo the old one.
  logic [abq_pkg::PILOT_INDEX_W-1:0] len_taken;
  logic [7:0] accumulate_taken;
  logic [7:0] frames_most;

  always_ff @(posedge clk) begin
    if (!rst_n || hist_clear) begin
      len_taken <= len_pilots_m1;
      accumulate_taken <= accumulate;
      frames_most <= frames_limit;
    end else if (frames_limit > frames_most) begin
      frames_most <= frames_limit;
    end
  end

  // Pulses
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset && arm |=> !arm)
  else $error("frame sync: offset arm longer than one cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
      arm |-> 32'(arm_offset) < 256 * (32'(len_taken) + 1))
  else $error("frame sync: armed offset %0d not below LEN", arm_offset);

  assert property (@(posedge clk) disable iff (!rst_n) lock_pulse |-> arm && locked && !busy)
  else $error("frame sync: lock pulse without an armed offset and LOCKED");

  assert property (@(posedge clk) disable iff (!rst_n) slip_pulse |-> arm && locked && !lock_pulse)
  else $error("frame sync: slip pulse without an armed offset");

  assert property (@(posedge clk) disable iff (!rst_n) miss_pulse |-> !arm && !locked)
  else $error("frame sync: miss pulse with an armed offset or LOCKED");

  // A slip moves the offset in effect, as the control saw it in the cycle
  // before, by one or two slots modulo LEN
  logic        [abq_pkg::SLOT_W-1:0] offset_seen;
  int unsigned                       slip_length;
  int unsigned                       slip_distance;

  always_ff @(posedge clk) begin
    offset_seen <= offset_active;
  end

  assign slip_length = 256 * (32'(len_taken) + 1);
  assign slip_distance = (32'(arm_offset) + slip_length - 32'(offset_seen)) % slip_length;

  assert property (@(posedge clk) disable iff (!rst_n)
      slip_pulse |-> slip_distance == 1 || slip_distance == 2
          || slip_distance == slip_length - 1 || slip_distance == slip_length - 2)
  else $error("frame sync: slip from %0d to %0d", offset_seen, arm_offset);

  // The window's margin is the least M >= 4 with M^2 >= 4 x count
  longint unsigned count_at_end;
  longint unsigned margin;

  assign margin = 64'(track_margin);

  always_ff @(posedge clk) begin
    if (track_window_end) begin
      count_at_end <= 64'(track_count);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      track_judge_valid |-> margin >= 4 && margin * margin >= 4 * count_at_end
          && (margin == 4 || (margin - 1) * (margin - 1) < 4 * count_at_end))
  else $error("frame sync: margin %0d for %0d records in the marker", margin, count_at_end);

  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset && (lock_pulse || miss_pulse || slip_pulse)
      |=> !(lock_pulse || miss_pulse || slip_pulse))
  else $error("frame sync: status pulse longer than one cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset && !enable |=> !locked && !busy)
  else $error("frame sync: status held with ENABLE low");

  // Verdicts: one per judged window, 6 cycles after the frame start that
  // closes it, only while tracking, and a slip exactly where SLIP is set
  localparam int unsigned VERDICT_LATENCY = 6;
  localparam logic [abq_pkg::FRAME_W-1:0] FRAME_HALF = abq_pkg::FRAME_W'(1) << (abq_pkg::FRAME_W - 1);

  logic [VERDICT_LATENCY-1:0] start_seen;
  logic [VERDICT_LATENCY-1:0][abq_pkg::FRAME_W-1:0] start_number;
  logic tracking_seen;
  logic locked_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_seen <= '0;
    end else begin
      start_seen <= {start_seen[VERDICT_LATENCY-2:0], rec_frame_start};
    end
    start_number <= {start_number[VERDICT_LATENCY-2:0], rec_frame_number};
    tracking_seen <= tracking;
    locked_seen <= locked;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset && verdict_valid |=> !verdict_valid)
  else $error("frame sync: verdict valid longer than one cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid |-> start_seen[VERDICT_LATENCY-1]
          && verdict_next == start_number[VERDICT_LATENCY-1])
  else $error("frame sync: verdict for frame %0d not %0d cycles after its frame start",
              verdict_next, VERDICT_LATENCY);

  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid |-> tracking_seen && locked_seen && verdict_kind != 2'd3)
  else $error("frame sync: verdict %0d outside tracking", verdict_kind);

  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid |-> verdict_next - verdict_first != '0 && verdict_next - verdict_first < FRAME_HALF)
  else $error("frame sync: verdict for frames %0d to %0d", verdict_first, verdict_next);

  assert property (@(posedge clk) disable iff (!rst_n)
      slip_pulse == (verdict_valid && verdict_kind == abq_pkg::VERDICT_SLIP))
  else $error("frame sync: slip pulse and slip verdict apart");

  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict_kind == abq_pkg::VERDICT_GOOD |-> locked)
  else $error("frame sync: lock dropped on a good window");

  // Windows follow each other until a slip or a loss of lock
  logic                        chain_open;
  logic [abq_pkg::FRAME_W-1:0] chain_next;

  always_ff @(posedge clk) begin
    if (!rst_n || !locked) begin
      chain_open <= 1'b0;
    end else if (verdict_valid) begin
      chain_open <= verdict_kind != abq_pkg::VERDICT_SLIP;
      chain_next <= verdict_next;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && chain_open |-> verdict_first == chain_next)
  else $error("frame sync: window from frame %0d after a window up to %0d", verdict_first,
              chain_next);

  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset && !enable |=> !verdict_valid)
  else $error("frame sync: verdict with ENABLE low");

  // Histogram access
  assert property (@(posedge clk) disable iff (!rst_n) 32'(queue_count) <= QUEUE_DEPTH)
  else $error("frame sync: update queue over its depth");

  assert property (@(posedge clk) disable iff (!rst_n) pop[1] |-> pop[0] && head_bank[0] != head_bank[1])
  else $error("frame sync: two updates popped for one bank");

  assert property (@(posedge clk) disable iff (!rst_n)
      read_en |-> hist_idle && !hist_accumulate && !clear_busy)
  else $error("frame sync: scan read while the histogram updates or clears");

  // Sparse scan: only marked words are read, and a group's results never
  // land on results still waiting to leave
  assert property (@(posedge clk) disable iff (!rst_n) read_en |-> read_marked)
  else $error("frame sync: scan read a word the occupancy map shows empty");

  assert property (@(posedge clk) disable iff (!rst_n) result_reload |-> !results_waiting)
  else $error("frame sync: scan results overwritten before they left");

  assert property (@(posedge clk) disable iff (!rst_n) scan_start |-> hist_idle && !scan_busy)
  else $error("frame sync: scan started before the histogram drained");

  assert property (@(posedge clk) disable iff (!rst_n) hist_clear |-> !scan_busy)
  else $error("frame sync: clear during a scan");

  // Split lane accumulators add as one full-width sum
  for (genvar lane = 0; lane < CORR_LANES; lane++) begin : g_lane_sum
    assert property (@(posedge clk) disable iff (!rst_n)
        sum_valid |-> sweep_score[lane]
                      == (sum_first ? score_t'(0) : accumulator[lane])
                         + score_t'($signed(lane_sum[lane])))
    else $error("frame sync: lane %0d sweep score %0d not the sum of its parts", lane,
                sweep_score[lane]);
  end

  // Every lost update gets its pulse, so the owed count never saturates
  assert property (@(posedge clk) disable iff (!rst_n) drops_owed != '1)
  else $error("frame sync: histogram drop pulses owed past the counter");

  // Pulses owed to a stopped search never reach the new one; the register
  // ignores the one that leaves as ENABLE rises
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset && enable && !$past(
      enable
  ) |=> !drop_pulse && drops_owed == '0)
  else $error("frame sync: loss pulse of a stopped search after ENABLE was set");

  // Progress: busy stretches are bounded, and an acquisition decides after
  // at most ceil(FRAMES / ACCUMULATE) scans since its clear. FRAMES is read
  // at each test, so the largest value since the clear bounds the scans.
  int unsigned busy_run;
  int unsigned scans;
  int unsigned accumulate_frames;
  int unsigned scan_bound;

  assign accumulate_frames = accumulate_taken == '0 ? 1 : 32'(accumulate_taken);
  assign scan_bound = frames_most == '0 ? 1
                    : (32'(frames_most) + accumulate_frames - 1) / accumulate_frames;

  always_ff @(posedge clk) begin
    if (!rst_n || !busy) begin
      busy_run <= 0;
    end else begin
      busy_run <= busy_run + 1;
    end
    if (!rst_n || hist_clear) begin
      scans <= 0;
    end else if (scan_start) begin
      scans <= scans + 1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) busy_run <= BUSY_BOUND)
  else $error("frame sync: busy for more than %0d cycles", BUSY_BOUND);

  assert property (@(posedge clk) disable iff (!rst_n) scans <= scan_bound)
  else $error("frame sync: %0d scans since the clear, bound %0d", scans, scan_bound);

endmodule

bind abq_frame_sync abq_frame_sync_chk u_frame_sync_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .enable         (ctl.fs_enable),
    .frames_limit   (ctl.fs_frames),
    .accumulate     (ctl.fs_accumulate),
    .len_pilots_m1  (len_pilots_m1),
    .arm            (offset.arm),
    .arm_offset     (offset.offset),
    .locked         (ctl.fs_locked),
    .busy           (ctl.fs_busy),
    .lock_pulse     (ctl.fs_lock_pulse),
    .miss_pulse     (ctl.fs_miss_pulse),
    .slip_pulse     (ctl.fs_slip_pulse),
    .offset_active  (offset.offset_active),
    .rec_frame_start (rec.frame_start && rec.valid[0]),
    .rec_frame_number(rec.word[0][abq_pkg::FRAME_W-1:0]),
    .verdict_valid   (verdict.valid),
    .verdict_kind    (verdict.verdict),
    .verdict_first   (verdict.first),
    .verdict_next    (verdict.next),
    .tracking        (track_enable),
    .track_window_end (u_track.window_end),
    .track_judge_valid(u_track.judge_valid),
    .track_count      (u_track.count),
    .track_margin     (u_track.margin),
    .hist_accumulate(hist_accumulate),
    .hist_clear     (hist_clear),
    .clear_busy     (hist_clear_busy),
    .hist_idle      (hist_idle),
    .drops_owed     (u_hist.drops_owed),
    .drop_pulse     (ctl.fs_hist_drop_pulse),
    .pop            (u_hist.pop),
    .head_bank      (u_hist.head_bank),
    .queue_count    (u_hist.queue_count),
    .read_en        (read_en),
    .read_marked    (u_hist.occupied[read_addr]),
    .result_reload  (u_corr.tag_sum.valid && u_corr.tag_sum.last),
    .results_waiting(u_corr.shift_valid[abq_fsync_pkg::CORR_LANES-1:1] != '0),
    .scan_start     (scan_start),
    .scan_busy      (scan_busy),
    .sum_valid      (u_corr.tag_sum.valid),
    .sum_first      (u_corr.tag_sum.first),
    .lane_sum       (u_corr.lane_sum),
    .accumulator    (u_corr.accumulator),
    .sweep_score    (u_corr.sweep_score)
);
