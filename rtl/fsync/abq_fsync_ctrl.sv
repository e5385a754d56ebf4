// Acquisition and tracking control of the frame sync. An acquisition clears
// the histogram, lets it count ACCUMULATE frames, freezes it and has the
// correlator scan it while we keep the four best scores. The peak must reach
// MIN_PEAK and RATIO times the best score outside one offset of it. A pass
// arms the offset and moves to tracking. A failure counts on, and a failed
// scan that ends once FRAMES frames have passed since the clear reports a
// miss and starts over. Tracking acts on the window results: a slip arms the
// offset one or two slots away, and BAD bad windows in a row send us back to
// acquisition. Mode, ACCUMULATE, LEN and MARKER_LEN are taken at the clear,
// and a change of any of them starts over.
module abq_fsync_ctrl
  import abq_pkg::*;
  import abq_fsync_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                     enable,
    input logic                     all_offsets,
    input logic [              7:0] frames_limit,
    input logic [              7:0] accumulate,
    input logic [             15:0] min_peak,
    input logic [              7:0] ratio,
    input logic [              7:0] bad_limit,
    input logic [PILOT_INDEX_W-1:0] len_pilots_m1,
    input logic [ MARKER_LEN_W-1:0] marker_len,
    input logic                     frame_start,

    // Settings taken at the clear
    output logic       mode_all,
    output logic [7:0] accumulate_taken,

    // Histogram
    output logic hist_accumulate,
    output logic hist_clear,
    input  logic hist_clear_busy,
    input  logic hist_idle,

    // Correlator
    output logic                scan_start,
    output logic                scan_stop,
    input  logic                result_valid,
    input  score_t              result_score,
    input  logic   [SLOT_W-1:0] result_offset,
    input  logic                scan_done,

    // Tracking
    output logic track_enable,
    input  logic window_done,
    input  logic window_bad,
    input  logic window_slip,
    input  logic window_minus,
    input  logic window_two,

    // Slot map
    output logic              arm,
    output logic [SLOT_W-1:0] arm_offset,
    input  logic              applied,
    input  logic [SLOT_W-1:0] offset_active,

    // Status
    output logic              locked,
    output logic              busy,
    output logic [SLOT_W-1:0] peak_offset,
    output logic [      15:0] peak_count,
    output logic              lock_pulse,
    output logic              miss_pulse,
    output logic              slip_pulse,

    // Verdict of each window that tracking acts on
    output logic verdict_valid,
    output logic verdict_bad,
    output logic verdict_slip
);

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_CLEAR,
    ST_ACCUMULATE,
    ST_DRAIN,
    ST_SCAN,
    ST_SCALE,
    ST_TEST,
    ST_APPLY,
    ST_ALIGN,
    ST_TRACK
  } state_e;

  localparam int unsigned TOP = 4;
  localparam int unsigned LEAD_W = SCORE_W + 8;

  state_e                     state;
  logic   [              7:0] accumulate_frames;
  logic   [              7:0] bad_windows;
  logic   [              7:0] accumulated;
  logic   [              7:0] frames_seen;
  logic   [              7:0] bad_count;
  logic                       bad_last;
  logic   [       SLOT_W-1:0] last_offset;

  // Settings of this acquisition
  logic   [PILOT_INDEX_W-1:0] len_taken;
  logic   [ MARKER_LEN_W-1:0] marker_len_taken;
  logic                       config_changed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode_all <= 1'b0;
      accumulate_taken <= '0;
      len_taken <= '0;
      marker_len_taken <= '0;
    end else if (state == ST_IDLE) begin
      mode_all <= all_offsets;
      accumulate_taken <= accumulate;
      len_taken <= len_pilots_m1;
      marker_len_taken <= marker_len;
    end
  end

  assign config_changed = enable && state != ST_IDLE
      && (all_offsets != mode_all || accumulate != accumulate_taken
          || len_pilots_m1 != len_taken || marker_len != marker_len_taken);

  assign accumulate_frames = accumulate_taken == '0 ? 8'd1 : accumulate_taken;
  assign bad_windows = bad_limit == '0 ? 8'd1 : bad_limit;
  assign bad_last = bad_count >= bad_windows - 1'b1;
  assign last_offset = {len_taken, 8'hFF};

  // Four best scores, best first; equal scores keep the lower offset first
  logic   [TOP-1:0]             top_valid;
  score_t [TOP-1:0]             top_score;
  logic   [TOP-1:0][SLOT_W-1:0] top_offset;
  logic   [TOP-1:0]             beats;

  always_comb begin
    for (int rank = 0; rank < TOP; rank++) begin
      beats[rank] = !top_valid[rank] || result_score > top_score[rank];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || scan_start) begin
      top_valid <= '0;
    end else if (result_valid) begin
      for (int rank = 0; rank < TOP; rank++) begin
        if (beats[rank]) begin
          if (rank == 0 || !beats[rank-1]) begin
            top_valid[rank]  <= 1'b1;
            top_score[rank]  <= result_score;
            top_offset[rank] <= result_offset;
          end else begin
            top_valid[rank]  <= top_valid[rank-1];
            top_score[rank]  <= top_score[rank-1];
            top_offset[rank] <= top_offset[rank-1];
          end
        end
      end
    end
  end

  // Contrast test: the second peak is the best score not next to the peak
  logic   [SLOT_W-1:0] peak_next;
  logic   [SLOT_W-1:0] peak_prev;
  logic                second_found;
  score_t              second_score;
  logic   [LEAD_W-1:0] peak_scaled;
  logic   [LEAD_W-1:0] second_scaled;
  logic                peak_above_min;
  logic                test_pass;

  assign peak_next = top_offset[0] == last_offset ? '0 : top_offset[0] + 1'b1;
  assign peak_prev = top_offset[0] == '0 ? last_offset : top_offset[0] - 1'b1;

  always_comb begin
    second_found = 1'b0;
    second_score = '0;
    for (int rank = 1; rank < TOP; rank++) begin
      if (!second_found && top_valid[rank] && top_offset[rank] != peak_next
          && top_offset[rank] != peak_prev) begin
        second_found = 1'b1;
        second_score = top_score[rank];
      end
    end
    if (second_score < 0) begin
      second_score = '0;
    end
  end

  always_ff @(posedge clk) begin
    peak_scaled <= top_score[0] < 0 ? '0 : LEAD_W'(top_score[0]) << 4;
    second_scaled <= LEAD_W'(second_score) * LEAD_W'(ratio);
    peak_above_min <= top_valid[0] && top_score[0] >= score_t'({1'b0, min_peak});
  end

  assign test_pass = peak_above_min && peak_scaled >= second_scaled;

  // Sequence
  logic accumulate_end;
  logic frames_out;
  logic decide_fail;

  assign accumulate_end = frame_start && accumulated == accumulate_frames - 1'b1;
  assign frames_out = frames_seen >= frames_limit;
  assign decide_fail = state == ST_TEST && !test_pass;

  always_ff @(posedge clk) begin
    if (!rst_n || !enable || config_changed) begin
      state <= ST_IDLE;
    end else begin
      case (state)
        ST_IDLE: state <= ST_CLEAR;
        ST_CLEAR: if (!hist_clear && !hist_clear_busy) state <= ST_ACCUMULATE;
        ST_ACCUMULATE: if (accumulate_end) state <= ST_DRAIN;
        ST_DRAIN: if (hist_idle) state <= ST_SCAN;
        ST_SCAN: if (scan_done) state <= ST_SCALE;
        ST_SCALE: state <= ST_TEST;
        ST_TEST: begin
          if (test_pass) begin
            state <= ST_APPLY;
          end else if (frames_out) begin
            state <= ST_CLEAR;
          end else begin
            state <= ST_ACCUMULATE;
          end
        end
        ST_APPLY: if (applied) state <= ST_ALIGN;
        ST_ALIGN: if (frame_start) state <= ST_TRACK;
        ST_TRACK: begin
          if (window_done && window_slip) begin
            state <= ST_APPLY;
          end else if (window_done && window_bad && bad_last) begin
            state <= ST_CLEAR;
          end
        end
        // Never taken, because the state is reset and only given named values
        /* verilator coverage_off */
        default: state <= ST_IDLE;
        /* verilator coverage_on */
      endcase
    end
  end

  // Clear requests: on entry to the clear state
  always_ff @(posedge clk) begin
    if (!rst_n || !enable || config_changed) begin
      hist_clear <= 1'b0;
    end else begin
      hist_clear <= state == ST_IDLE
          || (decide_fail && frames_out)
          || (state == ST_TRACK && window_done && !window_slip && window_bad && bad_last);
    end
  end

  // Frame counts since the clear and in this accumulation
  //
  // These are zeroed in the idle state rather than by the reset itself,
  // which keeps the reset tree off their next-state logic. A reset always
  // passes through idle before either count is used.
  always_ff @(posedge clk) begin
    if (state == ST_IDLE || hist_clear) begin
      frames_seen <= '0;
      accumulated <= '0;
    end else begin
      if (frame_start && frames_seen != '1 && state != ST_CLEAR) begin
        frames_seen <= frames_seen + 1'b1;
      end
      if (state == ST_TEST) begin
        accumulated <= '0;
      end else if (state == ST_ACCUMULATE && frame_start) begin
        accumulated <= accumulated + 1'b1;
      end
    end
  end

  // Bad windows in a row
  always_ff @(posedge clk) begin
    if (!rst_n || state != ST_TRACK) begin
      bad_count <= '0;
    end else if (window_done) begin
      bad_count <= window_bad ? bad_count + 1'b1 : '0;
    end
  end

  // Offsets to the slot map, one or two slots on modulo LEN
  logic [SLOT_W:0] slip_step;
  logic [SLOT_W:0] slip_length;
  logic [SLOT_W:0] slip_up;
  logic [SLOT_W:0] slip_down;
  logic [SLOT_W-1:0] slip_offset;

  assign slip_step = window_two ? (SLOT_W + 1)'(2) : (SLOT_W + 1)'(1);
  assign slip_length = {1'b0, last_offset} + 1'b1;
  assign slip_up = {1'b0, offset_active} + slip_step;
  assign slip_down = {1'b0, offset_active} - slip_step;
  assign slip_offset = window_minus
      ? SLOT_W'(offset_active < SLOT_W'(slip_step) ? slip_down + slip_length : slip_down)
      : SLOT_W'(slip_up >= slip_length ? slip_up - slip_length : slip_up);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arm <= 1'b0;
      arm_offset <= '0;
      lock_pulse <= 1'b0;
      miss_pulse <= 1'b0;
      slip_pulse <= 1'b0;
      locked <= 1'b0;
      peak_offset <= '0;
      peak_count <= '0;
      verdict_valid <= 1'b0;
      verdict_bad <= 1'b0;
      verdict_slip <= 1'b0;
    end else begin
      arm <= 1'b0;
      lock_pulse <= 1'b0;
      miss_pulse <= 1'b0;
      slip_pulse <= 1'b0;
      verdict_valid <= 1'b0;
      if (!enable || config_changed) begin
        locked <= 1'b0;
      end else if (state == ST_TEST) begin
        peak_offset <= top_offset[0];
        peak_count <= top_score[0] < 0 ? '0
                    : top_score[0] > score_t'(16'hFFFF) ? 16'hFFFF : 16'(top_score[0]);
        if (test_pass) begin
          arm <= 1'b1;
          arm_offset <= top_offset[0];
          locked <= 1'b1;
          lock_pulse <= 1'b1;
        end else begin
          miss_pulse <= frames_out;
        end
      end else if (state == ST_TRACK && window_done) begin
        verdict_valid <= 1'b1;
        verdict_bad <= window_bad;
        verdict_slip <= window_slip;
        if (window_slip) begin
          arm <= 1'b1;
          arm_offset <= slip_offset;
          slip_pulse <= 1'b1;
        end else if (window_bad && bad_last) begin
          locked <= 1'b0;
        end
      end
    end
  end

  assign hist_accumulate = state == ST_ACCUMULATE;
  assign scan_start = state == ST_DRAIN && hist_idle;
  assign scan_stop = !enable || config_changed;
  assign track_enable = state == ST_TRACK;
  assign busy = state == ST_CLEAR || state == ST_DRAIN || state == ST_SCAN
             || state == ST_SCALE || state == ST_TEST;

endmodule
