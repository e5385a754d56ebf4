// Progress harness of the frame sync control: with the settings held, an
// acquisition scans at most ceil(FRAMES / ACCUMULATE) times (once for
// FRAMES = 0) before it locks or clears, no accumulation runs past
// ACCUMULATE frames, and a scan is never cut short by frame starts. FRAMES,
// ACCUMULATE, the mode, LEN and MARKER_LEN are held from the first cycle and
// every other input is free, so a scan may span any number of frames.
module abq_fsync_formal (
    input logic clk,
    input logic rst_n,

    input logic                                               enable,
    input logic                                               all_offsets,
    input logic                  [                       7:0] frames_limit,
    input logic                  [                       7:0] accumulate,
    input logic                  [                      15:0] min_peak,
    input logic                  [                       7:0] ratio,
    input logic                  [                       7:0] bad_limit,
    input logic                  [abq_pkg::PILOT_INDEX_W-1:0] len_pilots_m1,
    input logic                  [ abq_pkg::MARKER_LEN_W-1:0] marker_len,
    input logic                                               frame_start,
    input logic                                               hist_clear_busy,
    input logic                                               hist_idle,
    input logic                                               result_valid,
    input abq_fsync_pkg::score_t                              result_score,
    input logic                  [       abq_pkg::SLOT_W-1:0] result_offset,
    input logic                                               scan_done,
    input logic                                               window_done,
    input logic                                               window_bad,
    input logic                                               window_slip,
    input logic                                               window_minus,
    input logic                                               window_two,
    input logic                                               applied,
    input logic                  [       abq_pkg::SLOT_W-1:0] offset_active
);
  import abq_pkg::*;
  import abq_fsync_pkg::*;

  logic              mode_all;
  logic [       7:0] accumulate_taken;
  logic              hist_accumulate;
  logic              hist_clear;
  logic              scan_start;
  logic              scan_stop;
  logic              track_enable;
  logic              arm;
  logic [SLOT_W-1:0] arm_offset;
  logic              locked;
  logic              busy;
  logic [SLOT_W-1:0] peak_offset;
  logic [      15:0] peak_count;
  logic              lock_pulse;
  logic              miss_pulse;
  logic              slip_pulse;
  logic              verdict_valid;
  logic              verdict_bad;
  logic              verdict_slip;

  abq_fsync_ctrl u_ctrl (
      .clk             (clk),
      .rst_n           (rst_n),
      .enable          (enable),
      .all_offsets     (all_offsets),
      .frames_limit    (frames_limit),
      .accumulate      (accumulate),
      .min_peak        (min_peak),
      .ratio           (ratio),
      .bad_limit       (bad_limit),
      .len_pilots_m1   (len_pilots_m1),
      .marker_len      (marker_len),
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
      .arm             (arm),
      .arm_offset      (arm_offset),
      .applied         (applied),
      .offset_active   (offset_active),
      .locked          (locked),
      .busy            (busy),
      .peak_offset     (peak_offset),
      .peak_count      (peak_count),
      .lock_pulse      (lock_pulse),
      .miss_pulse      (miss_pulse),
      .slip_pulse      (slip_pulse),
      .verdict_valid   (verdict_valid),
      .verdict_bad     (verdict_bad),
      .verdict_slip    (verdict_slip)
  );

  // Frames owed to the scans so far, and frames accumulated, since the clear
  logic       started;
  logic [9:0] scan_frames;
  logic [9:0] accumulated;
  logic [9:0] accumulate_frames;
  logic [8:0] scans;

  assign accumulate_frames = accumulate == '0 ? 10'd1 : 10'(accumulate);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started <= 1'b0;
    end else begin
      started <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || hist_clear) begin
      scan_frames <= '0;
      accumulated <= '0;
      scans <= '0;
    end else begin
      if (scan_start) begin
        scan_frames <= scan_frames + accumulate_frames;
        scans <= scans + 1'b1;
      end
      if (hist_accumulate && frame_start) begin
        accumulated <= accumulated + 1'b1;
      end
    end
  end

  // The proof starts in reset
  logic                     first = 1'b1;

  logic [              7:0] frames_held;
  logic [              7:0] accumulate_held;
  logic                     all_offsets_held;
  logic [PILOT_INDEX_W-1:0] len_held;
  logic [ MARKER_LEN_W-1:0] marker_len_held;

  always_ff @(posedge clk) begin
    first <= 1'b0;
    frames_held <= frames_limit;
    accumulate_held <= accumulate;
    all_offsets_held <= all_offsets;
    len_held <= len_pilots_m1;
    marker_len_held <= marker_len;
  end

  always_comb begin
    if (first) begin
      assume (!rst_n);
    end else begin
      assume (frames_limit == frames_held && accumulate == accumulate_held);
      assume (all_offsets == all_offsets_held && len_pilots_m1 == len_held
              && marker_len == marker_len_held);
    end
    if (started && rst_n) begin
      // A further scan only while fewer than FRAMES frames were owed
      if (scan_start) begin
        assert (scan_frames == '0 || scan_frames < 10'(frames_limit));
      end
      assert (accumulated <= scan_frames + accumulate_frames);
    end
  end

  // Invariants that make the bound inductive. The control's states are
  // compared by their codes, in the order of its state_e.
  localparam logic [3:0] CTRL_LAST = 4'd9;
  localparam logic [3:0] CTRL_CLEAR = 4'd1;
  localparam logic [3:0] CTRL_ACCUMULATE = 4'd2;
  localparam logic [3:0] CTRL_DRAIN = 4'd3;
  localparam logic [3:0] CTRL_SCAN = 4'd4;
  localparam logic [3:0] CTRL_SCALE = 4'd5;
  localparam logic [3:0] CTRL_TEST = 4'd6;

  logic [3:0] ctrl_state;
  logic [9:0] ctrl_accumulated;
  logic [9:0] ctrl_frames_seen;
  logic [9:0] owed_seen;

  assign ctrl_state = 4'(u_ctrl.state);
  assign ctrl_accumulated = 10'(u_ctrl.accumulated);
  assign ctrl_frames_seen = 10'(u_ctrl.frames_seen);
  assign owed_seen = accumulated > 10'd255 ? 10'd255 : accumulated;

  always_comb begin
    if (!first) begin
      assert (ctrl_state <= CTRL_LAST);
      if (ctrl_state != '0) begin
        assert (accumulate_taken == accumulate && mode_all == all_offsets
                && u_ctrl.len_taken == len_pilots_m1 && u_ctrl.marker_len_taken == marker_len);
      end
      assert ((scans == '0) == (scan_frames == '0));
      assert (10'(scans) <= scan_frames);
      assert (!u_ctrl.hist_clear || ctrl_state == CTRL_CLEAR);
      if (ctrl_state == CTRL_CLEAR && !u_ctrl.hist_clear) begin
        assert (scans == '0 && accumulated == '0 && ctrl_accumulated == '0
                && ctrl_frames_seen == '0);
      end
      if (ctrl_state == CTRL_ACCUMULATE) begin
        assert (ctrl_accumulated < accumulate_frames);
        assert (accumulated == scan_frames + ctrl_accumulated);
        assert (ctrl_frames_seen >= owed_seen);
        assert (scans == '0 || scan_frames < 10'(frames_limit));
      end
      if (ctrl_state == CTRL_DRAIN) begin
        assert (ctrl_accumulated == accumulate_frames);
        assert (accumulated == scan_frames + accumulate_frames);
        assert (ctrl_frames_seen >= owed_seen);
        assert (scans == '0 || scan_frames < 10'(frames_limit));
      end
      if (ctrl_state == CTRL_SCAN || ctrl_state == CTRL_SCALE || ctrl_state == CTRL_TEST) begin
        assert (ctrl_accumulated == accumulate_frames);
        assert (accumulated == scan_frames);
        assert (ctrl_frames_seen >= owed_seen);
        assert (scans != '0);
      end
    end
  end

  // A running scan ends before any decision, whatever frame starts come
  logic       scan_running;
  logic [7:0] frames_at_scan;

  always_ff @(posedge clk) begin
    scan_running <= !first && rst_n && enable && ctrl_state == CTRL_SCAN && !scan_done;
    if (scan_start) begin
      frames_at_scan <= u_ctrl.frames_seen;
    end
  end

  always_comb begin
    if (!first && scan_running) begin
      assert (ctrl_state == CTRL_SCAN && !hist_clear && !miss_pulse && !lock_pulse);
    end
    if (started && rst_n && miss_pulse) begin
      assert (u_ctrl.frames_seen >= frames_limit);
    end
  end

  // The longest case is reachable: three scans at FRAMES = 3 and
  // ACCUMULATE = 1, then the miss. So are a pass and a miss of a scan during
  // which the FRAMES-th frame start came.
  always_comb begin
    if (started && rst_n) begin
      cover (frames_limit == 8'd3 && accumulate == 8'd1 && scans == 9'd3 && miss_pulse);
      cover (lock_pulse && frames_at_scan < frames_limit && u_ctrl.frames_seen >= frames_limit);
      cover (miss_pulse && frames_at_scan < frames_limit);
    end
  end

endmodule
