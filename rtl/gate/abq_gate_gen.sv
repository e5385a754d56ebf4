// Gate generator: for every data input, the gates of the coming cycles as
// 12-bit codes, emitted GATE_LEAD cycles ahead of their start. Epochs come
// into use 16 cycles after they are published and settings are seen six
// cycles after the register changes, which leaves time for the shared
// precompute and the start to have every value ready when a walker needs it.
// A stop (ENABLE cleared, an epoch restart, a jump of the count, an epoch out
// of reach) drops the gates already taken, and the next start waits for a
// fresh epoch. INPUTS below the number of data inputs builds walkers for the
// first INPUTS only and ties the other ports to 0, for a layout at a reduced
// size.
module abq_gate_gen #(
    parameter int unsigned COUNT_W = abq_pkg::GATE_COUNT_W,
    parameter int unsigned INPUTS = abq_pkg::NUM_DATA_INPUTS
) (
    input logic clk,
    input logic rst_n,
    input abq_pkg::coarse_t count,
    abq_epoch_if.monitor epoch,
    abq_raw_event_if.monitor raw[abq_pkg::NUM_INPUTS],
    abq_stats_ctl_if.gate snapshot,
    abq_gate_ctl_if.gate ctl,
    output logic [abq_pkg::NUM_DATA_INPUTS-1:0][abq_pkg::GATES_PER_CYCLE-1:0] gate_valid,
    output logic [abq_pkg::NUM_DATA_INPUTS-1:0][abq_pkg::GATES_PER_CYCLE-1:0][abq_pkg::FINE_W-1:0] gate_code,
    output logic [abq_pkg::NUM_DATA_INPUTS-1:0][abq_pkg::GATE_WIDTH_W-1:0] gate_width
);
  import abq_pkg::*;

  localparam int unsigned REL_W = 46;
  localparam int unsigned STEP_W = 40;
  localparam int unsigned FIXED_W = TIME_W + EPOCH_FRAC_W;
  localparam int unsigned SEEN_DELAY = 6;
  localparam int unsigned START_DEPTH = GATE_EPOCH_DELAY - SEEN_DELAY - 2;
  localparam int unsigned TABLE_AHEAD = SEEN_DELAY - 1;
  localparam int unsigned TARGET_AHEAD = GATE_LOOK + GATE_LEAD;
  localparam int unsigned TABLE_TARGET = TABLE_AHEAD + TARGET_AHEAD;
  localparam int unsigned START_TARGET = SEEN_DELAY + 1 + TARGET_AHEAD;
  localparam int unsigned TARGET_W = REL_W - FINE_W - EPOCH_FRAC_W;

  typedef struct packed {
    logic [FIXED_W-1:0] epoch_time;
    logic [PERIOD_W-1:0] period;
    logic [RECIP_W-1:0] recip;
  } epoch_t;

  typedef struct packed {
    logic [3:0] pitch;
    logic [GATE_OFFSET_W-1:0] offset;
    logic [NUM_DATA_INPUTS-1:0] mask;
    logic [GATE_GAP_W:0] gap;
    logic [NUM_DATA_INPUTS-1:0][GATE_WIDTH_W-1:0] width;
    logic signed [NUM_DATA_INPUTS-1:0][GATE_DELAY_W-1:0] delay;
  } seen_t;

  // Time-base load: the count did not step by one
  coarse_t count_next;
  logic count_known;
  logic jump;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_known <= 1'b0;
    end else begin
      count_known <= 1'b1;
    end
    count_next <= count + 1'b1;
  end

  assign jump = count_known && count != count_next;

  // Start and stop
  logic enable_q;
  logic stop;
  logic blocked;
  logic running;
  logic starting;
  logic take_epoch;
  logic start_last;
  logic start_abort;
  logic start_abort_q;
  logic reach_stop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= ctl.enable;
    end
  end

  assign stop = !enable_q || epoch.restart || jump || reach_stop;
  assign take_epoch = epoch.publish && !epoch.restart && enable_q && !blocked && !jump
      && !running && !starting && !start_abort_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      blocked <= 1'b0;
      running <= 1'b0;
      starting <= 1'b0;
    end else begin
      blocked <= jump || (blocked && !epoch.restart);
      if (stop) begin
        running  <= 1'b0;
        starting <= 1'b0;
      end else if (start_last) begin
        running  <= 1'b1;
        starting <= 1'b0;
      end else if (start_abort) begin
        starting <= 1'b0;
      end else if (take_epoch) begin
        starting <= 1'b1;
      end
    end
  end

  assign ctl.running = running;
  assign ctl.waiting = enable_q && !running;

  // Published epochs on their way to use
  logic [GATE_EPOCH_DELAY-1:0] publish_pipe;
  logic [START_DEPTH-1:0] start_pipe;
  epoch_t [START_DEPTH-1:0] epoch_pipe;
  epoch_t epoch_early;
  logic [FIXED_W-1:0] coming_epoch_time;
  logic [PERIOD_W-1:0] coming_period;
  logic [REL_W-1:0] table_epoch_time;
  logic [PERIOD_W-1:0] table_period;
  logic start_now;
  epoch_t published;

  assign published.epoch_time = {epoch.bundle.epoch, epoch.bundle.epoch_frac};
  assign published.period = epoch.bundle.period;
  assign published.recip = epoch.bundle.recip;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      publish_pipe <= '0;
      start_pipe <= '0;
      start_now <= 1'b0;
    end else begin
      publish_pipe <= {publish_pipe[GATE_EPOCH_DELAY-2:0], epoch.publish && !epoch.restart};
      start_pipe <= stop ? '0 : {start_pipe[START_DEPTH-2:0], take_epoch};
      start_now <= start_pipe[START_DEPTH-1] && !stop;
    end
    epoch_pipe <= {epoch_pipe[START_DEPTH-2:0], published};
    if (publish_pipe[START_DEPTH-1]) begin
      epoch_early <= epoch_pipe[START_DEPTH-1];
    end
    if (publish_pipe[START_DEPTH]) begin
      coming_epoch_time <= epoch_early.epoch_time;
      coming_period <= epoch_early.period;
    end
    table_epoch_time <= coming_epoch_time[REL_W-1:0];
    table_period <= coming_period;
  end

  // Reach: the epoch in use two cycles ahead against the count then, so that
  // the verdict for a cycle is a register in the cycle before it. The count
  // comes from its own register, which differs from the port only in the
  // cycle of a load, when the gates stop anyway.
  localparam int unsigned REACH_LSB = FINE_W + EPOCH_FRAC_W;
  localparam int unsigned REACH_CYCLES = 1024;
  localparam int unsigned REACH_AHEAD = 2;

  coarse_t reach_epoch;
  coarse_t reach_distance;
  logic reach_next;
  logic reach_now;

  assign reach_distance = reach_epoch - count_next - coarse_t'(REACH_AHEAD)
      + coarse_t'(REACH_CYCLES);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reach_next <= 1'b0;
      reach_now <= 1'b0;
    end else begin
      reach_next <= reach_distance < coarse_t'(2 * REACH_CYCLES);
      reach_now <= reach_next;
    end
    if (publish_pipe[GATE_EPOCH_DELAY-4]) begin
      reach_epoch <= coming_epoch_time[FIXED_W-1:REACH_LSB];
    end
  end

  assign reach_stop = running && !reach_now;

  // Settings as seen: six cycles after the register
  seen_t [SEEN_DELAY-1:0] seen_pipe;
  logic [GATE_OFFSET_W-1:0] offset_q;
  logic [3:0] pitch_q;
  seen_t seen_now;
  logic [3:0] pitch_written;

  always_comb begin
    if (ctl.pitch_log2 < 4'(GATE_PITCH_MIN)) begin
      pitch_written = 4'(GATE_PITCH_MIN);
    end else if (ctl.pitch_log2 > 4'(GATE_PITCH_MAX)) begin
      pitch_written = 4'(GATE_PITCH_MAX);
    end else begin
      pitch_written = ctl.pitch_log2;
    end
  end

  assign seen_now.pitch = pitch_written;
  assign seen_now.offset = ctl.offset & GATE_OFFSET_W'((9'd1 << pitch_written) - 9'd1);
  assign seen_now.mask = ctl.mask;
  assign seen_now.gap = ctl.min_gap < GATE_GAP_W'(GATE_GAP_FLOOR) ? (GATE_GAP_W + 1)'(GATE_GAP_FLOOR)
      : (GATE_GAP_W + 1)'(ctl.min_gap);
  assign seen_now.width = ctl.width;
  assign seen_now.delay = ctl.delay;

  always_ff @(posedge clk) begin
    seen_pipe <= {seen_pipe[SEEN_DELAY-2:0], seen_now};
    offset_q <= ctl.offset;
    pitch_q <= pitch_written;
  end

  // Inputs whose seen set differs from the last cycle's, registered from the
  // sets of this cycle and the next
  logic [NUM_DATA_INPUTS-1:0] seen_moved;

  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_DATA_INPUTS; i++) begin
      seen_moved[i] <= seen_pipe[SEEN_DELAY-2].pitch != seen_pipe[SEEN_DELAY-1].pitch
          || seen_pipe[SEEN_DELAY-2].offset != seen_pipe[SEEN_DELAY-1].offset
          || seen_pipe[SEEN_DELAY-2].gap != seen_pipe[SEEN_DELAY-1].gap
          || seen_pipe[SEEN_DELAY-2].mask[i] != seen_pipe[SEEN_DELAY-1].mask[i]
          || seen_pipe[SEEN_DELAY-2].width[i] != seen_pipe[SEEN_DELAY-1].width[i]
          || seen_pipe[SEEN_DELAY-2].delay[i] != seen_pipe[SEEN_DELAY-1].delay[i];
    end
  end

  // Shared table, from the epoch and pattern of the cycle of use
  logic [3:0][3:0][REL_W-1:0] table_time;
  logic [STEP_W-1:0] step;
  logic [STEP_W+1:0] step3;
  logic [3:0][1:0] place_across;
  logic [3:0][1:0] place_index;
  logic [3:0] place_first;
  logic [3:0][6:0] place_left;

  abq_gate_table #(
      .REL_W (REL_W),
      .STEP_W(STEP_W)
  ) u_table (
      .clk       (clk),
      .epoch_time(table_epoch_time),
      .period    (table_period),
      .target    (TARGET_W'(count + coarse_t'(TABLE_TARGET))),
      .offset    (offset_q),
      .pitch     (pitch_q),
      .table_time(table_time),
      .step      (step),
      .step3     (step3),
      .place_across(place_across),
      .place_index(place_index),
      .place_first(place_first),
      .place_left(place_left)
  );

  // Inputs
  logic handle;
  logic [NUM_DATA_INPUTS-1:0][GATE_KINDS-1:0][1:0] events;
  logic [NUM_DATA_INPUTS-1:0][1:0] late_count;
  logic [NUM_DATA_INPUTS-1:0][1:0] skip_count;
  logic [NUM_DATA_INPUTS-1:0][GATE_KINDS-1:0][GATE_COUNT_W-1:0] counts;
  logic [NUM_DATA_INPUTS-1:0] hit_valid;
  coarse_t [NUM_DATA_INPUTS-1:0] hit_coarse;
  logic late_any;

  logic [NUM_DATA_INPUTS-1:0] start_valid;
  logic [NUM_DATA_INPUTS-1:0] start_raw;

  // Read by the bound checker
  logic [NUM_DATA_INPUTS-1:0][1:0] handled;
  logic [NUM_DATA_INPUTS-1:0][2:0] taken_candidates;
  logic [NUM_DATA_INPUTS-1:0] switched;
  logic [NUM_DATA_INPUTS-1:0] skipping;
  logic [NUM_DATA_INPUTS-1:0][GATES_PER_CYCLE-1:0] taken_valid;
  logic [NUM_DATA_INPUTS-1:0][GATE_KINDS-1:0][GATE_COUNT_W-1:0] live_counts;

  assign handle = running && !stop;
  assign start_last = |start_valid;
  assign start_abort = starting && !stop && |start_raw && !reach_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_abort_q <= 1'b0;
    end else begin
      start_abort_q <= start_abort;
    end
  end

  for (genvar i = 0; i < INPUTS; i++) begin : g_input
    logic start;
    logic [6:0] start_remaining;
    logic [REL_W-1:0] start_time;
    logic signed [3:0] start_period;
    logic [STEP_W-1:0] start_step;
    logic [STEP_W+1:0] start_step3;
    logic [GATES_PER_CYCLE-1:0] take_valid;
    logic [GATES_PER_CYCLE-1:0][FINE_W-1:0] take_code;
    logic [GATES_PER_CYCLE-1:0][GATE_WIDTH_W-1:0] take_width;
    logic [1:0] held_count;

    assign hit_valid[i]  = raw[i].valid;
    assign hit_coarse[i] = raw[i].hit.coarse;

    abq_gate_start #(
        .REL_W (REL_W),
        .STEP_W(STEP_W)
    ) u_start (
        .clk            (clk),
        .rst_n          (rst_n),
        .flush          (stop),
        .valid          (start_now),
        .epoch_time     (epoch_early.epoch_time[REL_W-1:0]),
        .period         (epoch_early.period),
        .recip_top      (epoch_early.recip[RECIP_W-1-:16]),
        .target         (TARGET_W'(count + coarse_t'(START_TARGET))),
        .offset         (ctl.offset),
        .pitch          (pitch_written),
        .delay          (ctl.delay[i]),
        .start          (start),
        .start_remaining(start_remaining),
        .start_time     (start_time),
        .start_period   (start_period),
        .start_step     (start_step),
        .start_step3    (start_step3)
    );

    assign start_raw[i] = start;
    assign start_valid[i] = start && !stop && reach_next;

    abq_gate_walker #(
        .REL_W (REL_W),
        .STEP_W(STEP_W)
    ) u_walker (
        .clk            (clk),
        .rst_n          (rst_n),
        .handle         (handle),
        .start          (start_valid[i]),
        .start_remaining(start_remaining),
        .start_time     (start_time),
        .start_period   (start_period),
        .start_step     (start_step),
        .start_step3    (start_step3),
        .start_mask     (seen_pipe[SEEN_DELAY-2].mask[i]),
        .start_gap      (seen_pipe[SEEN_DELAY-2].gap),
        .start_width    (seen_pipe[SEEN_DELAY-2].width[i]),
        .epoch_next     (publish_pipe[GATE_EPOCH_DELAY-2]),
        .table_time     (table_time),
        .step           (step),
        .step3          (step3),
        .place_across   (place_across),
        .place_index    (place_index),
        .place_first    (place_first),
        .place_left     (place_left),
        .seen_moved     (seen_moved[i]),
        .mask           (seen_pipe[SEEN_DELAY-1].mask[i]),
        .gap            (seen_pipe[SEEN_DELAY-1].gap),
        .width          (seen_pipe[SEEN_DELAY-1].width[i]),
        .delay          (seen_pipe[SEEN_DELAY-1].delay[i]),
        .take_valid     (take_valid),
        .take_code      (take_code),
        .take_width     (take_width),
        .late_count     (late_count[i]),
        .skip_count     (skip_count[i]),
        .handled        (handled[i]),
        .taken_candidates(taken_candidates[i]),
        .switched       (switched[i]),
        .skipping       (skipping[i])
    );

    assign taken_valid[i] = take_valid;

    abq_gate_out u_out (
        .clk        (clk),
        .rst_n      (rst_n),
        .flush      (stop),
        .clear_width(!enable_q),
        .count      (count),
        .take_valid (take_valid),
        .take_code  (take_code),
        .take_width (take_width),
        .hit_valid  (hit_valid[i]),
        .hit_coarse (hit_coarse[i]),
        .holdoff    (ctl.holdoff),
        .gate_valid (gate_valid[i]),
        .gate_code  (gate_code[i]),
        .gate_width (gate_width[i]),
        .held_count (held_count)
    );

    assign events[i][0] = 2'(gate_valid[i][0]) + 2'(gate_valid[i][1]);
    assign events[i][1] = held_count;
    assign events[i][2] = late_count[i];
    assign events[i][3] = skip_count[i];

    abq_gate_count #(
        .COUNT_W(COUNT_W)
    ) u_count (
        .clk     (clk),
        .rst_n   (rst_n),
        .taken   (snapshot.take),
        .events  (events[i]),
        .snapshot(counts[i]),
        .running_count(live_counts[i])
    );

    assign ctl.gates[i] = counts[i][0];
    assign ctl.held[i]  = counts[i][1];
    assign ctl.late[i]  = counts[i][2];
    assign ctl.skipped[i] = counts[i][3];
  end

  // Inputs left out of a reduced build
  for (genvar i = INPUTS; i < NUM_DATA_INPUTS; i++) begin : g_unused
    assign hit_valid[i] = 1'b0;
    assign hit_coarse[i] = '0;
    assign start_raw[i] = 1'b0;
    assign start_valid[i] = 1'b0;
    assign late_count[i] = '0;
    assign skip_count[i] = '0;
    assign handled[i] = '0;
    assign taken_candidates[i] = '0;
    assign switched[i] = 1'b0;
    assign skipping[i] = 1'b0;
    assign taken_valid[i] = '0;
    assign gate_valid[i] = '0;
    assign gate_code[i] = '0;
    assign gate_width[i] = '0;
    assign events[i] = '0;
    assign counts[i] = '0;
    assign live_counts[i] = '0;
    assign ctl.gates[i] = '0;
    assign ctl.held[i] = '0;
    assign ctl.late[i] = '0;
    assign ctl.skipped[i] = '0;
  end

  // One pulse per cycle with a drop or a stop for reach, two cycles after it
  logic [NUM_DATA_INPUTS-1:0] late_flag;
  logic reach_flag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_flag <= '0;
      reach_flag <= 1'b0;
      late_any <= 1'b0;
    end else begin
      for (int i = 0; i < NUM_DATA_INPUTS; i++) begin
        late_flag[i] <= late_count[i] != '0;
      end
      reach_flag <= reach_stop || start_abort_q;
      late_any <= |late_flag || reach_flag;
    end
  end

  assign ctl.late_pulse = late_any;

endmodule
