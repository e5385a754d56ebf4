// Frame sync. In-gate detection records that are not flagged servo unlocked
// feed a histogram of mapped slots, which the correlator scans for the
// marker to find the frame offset; the offset found is armed in the slot
// map. Once locked, the same records are checked frame by frame against the
// marker at the offset in effect and the two offsets on each side, so a
// slip of one or two slots is corrected and a lost frame sends us back to
// acquisition. Every window that tracking judges leaves as a verdict with the
// numbers of its first frame and of the frame that closes it.
module abq_frame_sync
  import abq_pkg::*;
  import abq_fsync_pkg::*;
(
    input logic clk,
    input logic rst_n,

    abq_record_if.sink     rec,
    abq_offset_if.fsync    offset,
    abq_fsync_ctl_if.fsync ctl,
    abq_fsync_verdict_if.fsync verdict,

    input logic [PILOT_INDEX_W-1:0] len_pilots_m1,
    input logic [ MARKER_LEN_W-1:0] marker_len
);

  // Input stage
  logic [LANES-1:0]             hit_valid;
  logic [LANES-1:0][SLOT_W-1:0] hit_mapped;
  logic [LANES-1:0][SLOT_W-1:0] hit_slot;
  logic                         frame_start;
  logic [      FRAME_W-1:0]     frame_number;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hit_valid   <= '0;
      frame_start <= 1'b0;
    end else begin
      frame_start <= rec.frame_start && rec.valid[0];
      for (int lane = 0; lane < LANES; lane++) begin
        automatic record_t word = rec.word[lane];
        hit_valid[lane] <= rec.valid[lane] && !rec.frame_start
            && word[REC_INPUT_LSB+:INPUT_W] < INPUT_W'(NUM_DATA_INPUTS)
            && word[REC_FLAGS_LSB+FLAG_IN_GATE] && !word[REC_FLAGS_LSB+FLAG_UNLOCKED];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      hit_mapped[lane] <= rec.mapped_slot[lane];
      hit_slot[lane]   <= rec.word[lane][REC_SLOT_LSB+:SLOT_W];
    end
    if (rec.frame_start && rec.valid[0]) begin
      frame_number <= rec.word[0][FRAME_W-1:0];
    end
  end

  // Marker length beyond the register's 1,024 slots is taken as 1,024
  logic [MARKER_LEN_W-1:0] marker_slots;

  assign marker_slots = marker_len > MARKER_LEN_W'(MARKER_MAX) ? MARKER_LEN_W'(MARKER_MAX)
                      : marker_len;

  // ENABLE set from 0, when the owed loss pulses of the last search are dropped
  logic enable_last;
  logic enable_rise;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_last <= 1'b0;
    end else begin
      enable_last <= ctl.fs_enable;
    end
  end

  assign enable_rise = ctl.fs_enable && !enable_last;

  // Units
  logic                       mode_all;
  logic   [              7:0] accumulate_taken;
  logic                       hist_accumulate;
  logic                       hist_clear;
  logic                       hist_clear_busy;
  logic                       hist_idle;
  // Seen by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                       scan_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   [PILOT_INDEX_W-1:0] occupied_row_addr;
  logic   [         BINS-1:0] occupied_row;
  logic                       read_en;
  logic   [ HWORD_ADDR_W-1:0] read_addr;
  hword_t                     read_data;
  logic                       scan_start;
  logic                       scan_stop;
  logic                       result_valid;
  score_t                     result_score;
  logic   [       SLOT_W-1:0] result_offset;
  logic                       scan_done;
  logic                       track_enable;
  logic                       window_done;
  logic                       window_bad;
  logic                       window_slip;
  logic                       window_minus;
  logic                       window_two;
  logic   [      FRAME_W-1:0] window_first;
  logic   [      FRAME_W-1:0] window_next;
  logic                       verdict_valid;
  logic                       verdict_bad;
  logic                       verdict_slip;

  abq_fsync_hist u_hist (
      .clk              (clk),
      .rst_n            (rst_n),
      .accumulate       (hist_accumulate),
      .hit_valid        (hit_valid),
      .hit_slot         (hit_mapped),
      .clear_start      (hist_clear),
      .clear_busy       (hist_clear_busy),
      .read_en          (read_en),
      .read_addr        (read_addr),
      .read_data        (read_data),
      .occupied_row_addr(occupied_row_addr),
      .occupied_row     (occupied_row),
      .idle             (hist_idle),
      .restart          (enable_rise),
      .drop_pulse       (ctl.fs_hist_drop_pulse)
  );

  abq_fsync_corr u_corr (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (scan_start),
      .stop             (scan_stop),
      .all_offsets      (mode_all),
      .len_pilots_m1    (len_pilots_m1),
      .marker_len       (marker_slots),
      .marker           (ctl.marker),
      .read_en          (read_en),
      .read_addr        (read_addr),
      .read_data        (read_data),
      .occupied_row_addr(occupied_row_addr),
      .occupied_row     (occupied_row),
      .result_valid     (result_valid),
      .result_score     (result_score),
      .result_offset    (result_offset),
      .done             (scan_done),
      .busy             (scan_busy)
  );

  abq_fsync_track u_track (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (track_enable),
      .hit_valid   (hit_valid),
      .hit_slot    (hit_slot),
      .frame_start (frame_start),
      .frame_number(frame_number),
      .marker_len  (marker_slots),
      .marker      (ctl.marker),
      .window      (ctl.fs_track_window),
      .accumulate  (accumulate_taken),
      .min_peak    (ctl.fs_min_peak),
      .window_done (window_done),
      .window_bad  (window_bad),
      .window_slip (window_slip),
      .window_minus(window_minus),
      .window_two  (window_two),
      .window_first(window_first),
      .window_next (window_next)
  );

  abq_fsync_ctrl u_ctrl (
      .clk             (clk),
      .rst_n           (rst_n),
      .enable          (ctl.fs_enable),
      .all_offsets     (ctl.fs_all_offsets),
      .frames_limit    (ctl.fs_frames),
      .accumulate      (ctl.fs_accumulate),
      .min_peak        (ctl.fs_min_peak),
      .ratio           (ctl.fs_ratio),
      .bad_limit       (ctl.fs_track_bad),
      .len_pilots_m1   (len_pilots_m1),
      .marker_len      (marker_slots),
      .frame_start     (frame_start),
      .mode_all        (mode_all),
      .accumulate_taken(accumulate_taken),
      .hist_accumulate (hist_accumulate),
      .hist_clear      (hist_clear),
      .hist_clear_busy (hist_clear_busy),
      .hist_idle       (hist_idle),
      .scan_start      (scan_start),
      .scan_stop       (scan_stop),
      .result_valid    (result_valid),
      .result_score    (result_score),
      .result_offset   (result_offset),
      .scan_done       (scan_done),
      .track_enable    (track_enable),
      .window_done     (window_done),
      .window_bad      (window_bad),
      .window_slip     (window_slip),
      .window_minus    (window_minus),
      .window_two      (window_two),
      .arm             (offset.arm),
      .arm_offset      (offset.offset),
      .applied         (offset.applied),
      .offset_active   (offset.offset_active),
      .locked          (ctl.fs_locked),
      .busy            (ctl.fs_busy),
      .peak_offset     (ctl.fs_peak_offset),
      .peak_count      (ctl.fs_peak_count),
      .lock_pulse      (ctl.fs_lock_pulse),
      .miss_pulse      (ctl.fs_miss_pulse),
      .slip_pulse      (ctl.fs_slip_pulse),
      .verdict_valid   (verdict_valid),
      .verdict_bad     (verdict_bad),
      .verdict_slip    (verdict_slip)
  );

  // Verdict of each judged window, with its frame numbers taken alongside
  logic [FRAME_W-1:0] verdict_first;
  logic [FRAME_W-1:0] verdict_next;

  always_ff @(posedge clk) begin
    if (window_done) begin
      verdict_first <= window_first;
      verdict_next  <= window_next;
    end
  end

  assign verdict.valid = verdict_valid;
  assign verdict.verdict = verdict_slip ? VERDICT_SLIP : verdict_bad ? VERDICT_BAD : VERDICT_GOOD;
  assign verdict.first = verdict_first;
  assign verdict.next = verdict_next;

endmodule
