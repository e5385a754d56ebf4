// Harness of the decoy counters' record side, entry queue and tap side at
// small counts. The records, frame starts, run state and tap groups are
// free, within the order that the record path and the sifting tap keep. The
// harness counts every record and group itself, per frame, and checks what
// the record side and the tap side hand on.
module abq_decoy_formal #(
    parameter int unsigned FRAME_COUNT_W = 3,
    parameter int unsigned QUEUE_DEPTH = 4,
    parameter int unsigned NUMBER_W = 6
) (
    input logic clk,

    // Record path at the unit's output
    input logic [abq_pkg::LANES-1:0] valid,
    input logic [abq_pkg::LANES-1:0][abq_pkg::INPUT_W-1:0] code,
    input logic [abq_pkg::LANES-1:0] unlocked,
    input logic [abq_pkg::LANES-1:0] covered,
    input logic [abq_pkg::LANES-1:0][abq_pkg::DECOY_CLASS_W-1:0] slot_class,
    input logic frame_start,
    input logic [NUMBER_W-1:0] start_number,
    input logic start_realign,
    input logic restart,
    input logic reconfig,
    input logic run,
    input abq_pkg::decoy_cfg_t cfg,

    // Tap
    input logic [abq_pkg::LANES-1:0] tap_valid,
    input logic [abq_pkg::LANES-1:0][1:0] tap_kind,
    input logic [abq_pkg::LANES-1:0][abq_pkg::DECOY_CLASS_W-1:0] tap_class,
    input logic [abq_pkg::LANES-1:0] tap_basis,
    input logic tap_frame_start,
    input logic tap_run_end
);
  import abq_pkg::*;
  import abq_decoy_pkg::*;

  localparam int unsigned TAP_DELAY = 1;
  localparam int unsigned FILL_W = $clog2(QUEUE_DEPTH) + 1;
  localparam logic [FRAME_COUNT_W-1:0] LIMIT = '1;
  localparam int unsigned TALLY_W = FRAME_COUNT_W + 1;

  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // Words as the record side reads them
  record_t [LANES-1:0] word;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      word[lane] = '0;
      word[lane][REC_INPUT_LSB+:INPUT_W] = frame_start ? REC_CODE_FRAME : code[lane];
      word[lane][REC_FLAGS_LSB+FLAG_UNLOCKED] = unlocked[lane];
    end
    word[0][REC_FLAGS_LSB+FRAME_FLAG_REALIGN] = frame_start && start_realign;
    word[0][NUMBER_W-1:0] = start_number;
  end

  // Units
  logic push;
  entry_kind_e entry_kind;
  logic entry_whole;
  logic entry_reconfig;
  logic entry_qualify;
  logic [DECOY_FRAMES_W-1:0] entry_frames;
  logic [NUMBER_W-1:0] entry_number;
  logic [RECORD_COUNTS-1:0][FRAME_COUNT_W-1:0] entry_counts;

  abq_decoy_frame #(
      .FRAME_COUNT_W(FRAME_COUNT_W),
      .NUMBER_W(NUMBER_W)
  ) u_frame (
      .clk           (clk),
      .rst_n         (rst_n),
      .valid         (valid),
      .word          (word),
      .covered       (covered),
      .slot_class    (slot_class),
      .frame_start   (frame_start),
      .restart       (restart),
      .reconfig      (reconfig),
      .run           (run),
      .cfg           (cfg),
      .push          (push),
      .entry_kind    (entry_kind),
      .entry_whole   (entry_whole),
      .entry_reconfig(entry_reconfig),
      .entry_qualify (entry_qualify),
      .entry_frames  (entry_frames),
      .entry_number  (entry_number),
      .entry_counts  (entry_counts)
  );

  typedef struct packed {
    entry_kind_e kind;
    logic whole;
    logic reconfig;
    logic qualify;
    logic [DECOY_FRAMES_W-1:0] frames;
    logic [NUMBER_W-1:0] number;
    logic [RECORD_COUNTS-1:0][FRAME_COUNT_W-1:0] counts;
  } entry_t;

  entry_t entry;
  entry_t head;
  logic pop;
  logic head_valid;
  logic [FILL_W-1:0] fill;

  assign entry = '{
          kind: entry_kind,
          whole: entry_whole,
          reconfig: entry_reconfig,
          qualify: entry_qualify,
          frames: entry_frames,
          number: entry_number,
          counts: entry_counts
      };

  abq_decoy_queue #(
      .WIDTH($bits(entry_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (push),
      .push_data (entry),
      .pop       (pop),
      .head_valid(head_valid),
      .head      (head),
      .fill      (fill)
  );

  logic done_valid;
  entry_kind_e done_kind;
  logic done_whole;
  logic done_reconfig;
  logic done_qualify;
  logic [DECOY_FRAMES_W-1:0] done_frames;
  logic [NUMBER_W-1:0] done_number;
  logic [DECOY_COUNTERS-1:0][FRAME_COUNT_W-1:0] done_counts;
  logic tap_pending;

  abq_decoy_events #(
      .FRAME_COUNT_W(FRAME_COUNT_W),
      .TAP_DELAY    (TAP_DELAY),
      .NUMBER_W     (NUMBER_W)
  ) u_events (
      .clk            (clk),
      .rst_n          (rst_n),
      .tap_valid      (tap_valid),
      .tap_kind       (tap_kind),
      .tap_class      (tap_class),
      .tap_basis      (tap_basis),
      .tap_frame_start(tap_frame_start),
      .tap_run_end    (tap_run_end),
      .pop            (pop),
      .head_valid     (head_valid),
      .head_kind      (head.kind),
      .head_whole     (head.whole),
      .head_reconfig  (head.reconfig),
      .head_qualify   (head.qualify),
      .head_frames    (head.frames),
      .head_number    (head.number),
      .head_counts    (head.counts),
      .done_valid     (done_valid),
      .done_kind      (done_kind),
      .done_whole     (done_whole),
      .done_reconfig  (done_reconfig),
      .done_qualify   (done_qualify),
      .done_frames    (done_frames),
      .done_number    (done_number),
      .done_counts    (done_counts),
      .pending        (tap_pending)
  );

  // -------------------------------------------------------------------
  // What the record path and the tap keep
  // -------------------------------------------------------------------

  // Frame numbers rise by one within a run and never fall
  logic [NUMBER_W-1:0] last_number = '0;
  logic numbered = 1'b0;
  logic running = 1'b0;
  logic run_seen = 1'b0;

  always_ff @(posedge clk) begin
    run_seen <= run;
    if (frame_start) begin
      last_number <= start_number;
      numbered <= 1'b1;
      running <= 1'b1;
    end else if (run_seen && !run) begin
      running <= 1'b0;
    end
  end

  // Marks on the record side still to reach the tap, oldest first
  logic [QUEUE_DEPTH-1:0] mark_is_end = '0;
  logic [FILL_W-1:0] marks = '0;
  logic mark_in;
  logic mark_out;

  assign mark_in  = frame_start || (run_seen && !run);
  assign mark_out = tap_frame_start || tap_run_end;

  // A mark on the tap takes its entry a cycle later, after the tap delay
  logic mark_delayed = 1'b0;

  always_ff @(posedge clk) begin
    mark_delayed <= mark_out;
  end

  always_ff @(posedge clk) begin
    if (mark_out) begin
      mark_is_end <= mark_is_end >> 1;
    end
    if (mark_in) begin
      mark_is_end[marks-FILL_W'(mark_out)] <= !frame_start;
    end
    marks <= marks + FILL_W'(mark_in) - FILL_W'(mark_out);
  end

  always_comb begin
    if (frame_start) begin
      assume (run && valid == '1);
    end
    if (!run) begin
      assume (valid == '0);
    end
    if (frame_start && running) begin
      assume (start_number == last_number + 1'b1);
    end
    if (frame_start && numbered && !running) begin
      assume (start_number > last_number);
    end
    assume (!(tap_frame_start && tap_run_end));
    if (tap_frame_start) assume (marks != '0 && !mark_is_end[0]);
    if (tap_run_end) assume (marks != '0 && mark_is_end[0]);
    assume (marks + FILL_W'(mark_delayed) < FILL_W'(QUEUE_DEPTH) || !mark_in || mark_delayed);
    // Frame numbers stay clear of the wrap within the proof
    assume (start_number < {NUMBER_W{1'b1}} - NUMBER_W'(24));
  end

  // -------------------------------------------------------------------
  // The harness's own counts
  // -------------------------------------------------------------------

  // Records of the open frame, per result count
  logic [RECORD_COUNTS-1:0][TALLY_W-1:0] records = '0;
  logic in_frame = 1'b0;
  logic frame_enable = 1'b0;
  logic frame_broken = 1'b0;
  logic [RECORD_COUNTS-1:0][TALLY_W-1:0] records_next;
  logic broken_next;

  always_comb begin
    records_next = records;
    broken_next  = frame_broken;
    for (int lane = 0; lane < LANES; lane++) begin
      if (valid[lane] && !frame_start && code[lane] < INPUT_W'(NUM_DATA_INPUTS)) begin
        if (covered[lane]) begin
          records_next[slot_class[lane]] = records_next[slot_class[lane]] + 1'b1;
        end else begin
          records_next[RECORD_UNCOVERED] = records_next[RECORD_UNCOVERED] + 1'b1;
        end
        broken_next = broken_next || unlocked[lane];
      end
    end
    for (int index = 0; index < RECORD_COUNTS; index++) begin
      if (records_next[index] > TALLY_W'(LIMIT)) records_next[index] = TALLY_W'(LIMIT);
    end
  end

  logic records_short;
  logic whole_expected;

  always_comb begin
    records_short = 1'b1;
    for (int index = 0; index < RECORD_COUNTS; index++) begin
      if (records[index] >= TALLY_W'(LIMIT)) records_short = 1'b0;
    end
  end

  assign whole_expected = frame_start && in_frame && frame_enable && !frame_broken && records_short
      && !start_realign && !restart && !unlocked[0];

  always_ff @(posedge clk) begin
    if (frame_start) begin
      in_frame <= 1'b1;
      frame_enable <= cfg.enable;
      frame_broken <= unlocked[0];
      records <= '0;
    end else if (run_seen && !run) begin
      in_frame <= 1'b0;
      records  <= '0;
    end else if (in_frame) begin
      records <= records_next;
      frame_broken <= broken_next;
    end
  end

  // Groups of the tap frame, per result count, handed on with the mark
  logic [EVENT_COUNTS-1:0][TALLY_W-1:0] groups = '0;
  logic [EVENT_COUNTS-1:0][TALLY_W-1:0] groups_next;
  logic [EVENT_COUNTS-1:0][TALLY_W-1:0] groups_closed;
  logic groups_closed_valid = 1'b0;
  logic [EVENT_COUNTS-1:0][TALLY_W-1:0] groups_done;
  logic groups_done_valid = 1'b0;

  always_comb begin
    groups_next = groups;
    for (int lane = 0; lane < LANES; lane++) begin
      if (tap_valid[lane]) begin
        int unsigned event_slot;
        int unsigned multi_slot;
        event_slot = DECOY_CLASSES * int'(tap_basis[lane]) + int'(tap_class[lane]);
        multi_slot = 2 * DECOY_CLASSES + int'(tap_class[lane]);
        if (tap_kind[lane] == TAP_CODE_EVENT || tap_kind[lane] == TAP_CODE_SQUASHED) begin
          groups_next[event_slot] = groups_next[event_slot] + 1'b1;
        end
        if (tap_kind[lane] == TAP_CODE_SQUASHED || tap_kind[lane] == TAP_CODE_DROPPED) begin
          groups_next[multi_slot] = groups_next[multi_slot] + 1'b1;
        end
      end
    end
    for (int index = 0; index < EVENT_COUNTS; index++) begin
      if (groups_next[index] > TALLY_W'(LIMIT)) groups_next[index] = TALLY_W'(LIMIT);
    end
  end

  always_ff @(posedge clk) begin
    groups <= mark_out ? '0 : groups_next;
    groups_closed <= groups_next;
    groups_closed_valid <= mark_out;
    groups_done <= groups_closed;
    groups_done_valid <= groups_closed_valid;
  end

  // -------------------------------------------------------------------
  // Properties
  // -------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // Every record is counted once, in its frame, and only a frame
      // that the rules call whole is handed on as whole
      if (push && entry_kind == ENTRY_FRAME) begin
        assert (entry_whole == whole_expected);
        if (entry_whole) begin
          for (int index = 0; index < RECORD_COUNTS; index++) begin
            assert (TALLY_W'(entry_counts[index]) == records[index]);
          end
        end
      end

      // Every group is counted once, in the frame its tap mark closes
      if (done_valid) begin
        assert (groups_done_valid);
        if (done_whole) begin
          for (int index = 0; index < EVENT_COUNTS; index++) begin
            assert (TALLY_W'(done_counts[event_index(index)]) == groups_done[index]);
          end
        end
      end

      assert (fill <= FILL_W'(QUEUE_DEPTH));
    end
  end

endmodule
