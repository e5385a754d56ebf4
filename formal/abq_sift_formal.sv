// Harness of the sifting unit's group stage, packer and output queue. The
// classified stage is free every cycle; each kept record carries a fresh
// identity in its slot field, so the events leaving in words must show
// strictly rising identities, and counts tie groups, the decoy tap and words
// together.
module abq_sift_formal #(
    parameter int unsigned ID_W = 16,
    parameter bit PROVE_QUEUE = 1'b1,
    parameter bit PROVE_ORDER = 1'b1
) (
    input logic clk,
    input abq_sift_pkg::classified_t classified
);
  import abq_pkg::*;
  import abq_sift_pkg::*;

  localparam int unsigned FILL_W = $clog2(QUEUE_DEPTH) + 1;
  localparam int unsigned TALLY_W = 8;

  logic rst_n = 1'b0;
  grouped_t grouped;
  logic group_open;
  logic [QUEUE_PORTS-1:0] push_valid;
  queue_entry_t [QUEUE_PORTS-1:0] push_entry;
  increments_t closed_counts;
  logic word_open;
  logic [SIFT_COUNT_W:0] word_events;
  logic [LANES-1:0] pop_valid;
  record_t [LANES-1:0] pop_word;
  logic [LANES-1:0][DECOY_CLASS_W-1:0] pop_slot_class;
  tap_group_t [LANES-1:0] tap_groups;
  logic tap_frame_start;
  logic tap_run_end;
  logic pop_frame_start;
  logic [FILL_W-1:0] fill;
  logic [QUEUE_PORTS-1:0] write_valid;
  logic push_run_end;
  logic write_run_end;
  logic run_gap;
  logic run_idle_end;
  logic run_owed;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  abq_sift_group u_group (
      .clk       (clk),
      .rst_n     (rst_n),
      .classified(classified),
      .grouped   (grouped),
      .group_open(group_open)
  );

  abq_sift_pack u_pack (
      .clk               (clk),
      .rst_n             (rst_n),
      .grouped           (grouped),
      .passed_frame_start(1'b0),
      .passed_run_end    (1'b0),
      .push_valid        (push_valid),
      .push_entry        (push_entry),
      .push_run_end      (push_run_end),
      .closed_counts     (closed_counts),
      .word_open         (word_open),
      .word_events       (word_events),
      .tap_groups        (tap_groups),
      .tap_frame_start   (tap_frame_start),
      .tap_run_end       (tap_run_end)
  );

  abq_sift_queue u_queue (
      .clk            (clk),
      .rst_n          (rst_n),
      .push_valid     (push_valid),
      .push_entry     (push_entry),
      .push_run_end   (push_run_end),
      .pop_valid      (pop_valid),
      .pop_word       (pop_word),
      .pop_slot_class (pop_slot_class),
      .pop_frame_start(pop_frame_start),
      .fill           (fill),
      .write_valid    (write_valid),
      .write_run_end  (write_run_end),
      .run_gap        (run_gap),
      .run_idle_end   (run_idle_end),
      .run_owed       (run_owed)
  );

  // Identities of kept records
  logic [ ID_W-1:0] next_id = '0;
  logic [LANES-1:0] kept;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      kept[lane] = classified.lanes[lane].record_class == CLASS_KEPT;
    end
  end

  // An end of run comes in a cycle of its own, the run state stays low for
  // the cycle after it, and the next end is at least four cycles later, as
  // two register writes apart
  logic [2:0] since_end = '1;

  always_ff @(posedge clk) begin
    since_end <= classified.run_end ? 3'd0 : since_end == '1 ? since_end : since_end + 1'b1;
  end

  // What the input stage sends: a frame start alone and with its own code,
  // detection records with their input number, fresh identities in order
  always_comb begin
    if (classified.run_end || since_end == 3'd0) begin
      assume (!classified.frame_start);
      for (int lane = 0; lane < LANES; lane++) begin
        assume (classified.lanes[lane].record_class == CLASS_NONE);
      end
    end
    if (since_end < 3'd3) assume (!classified.run_end);
    if (classified.frame_start) begin
      for (int lane = 0; lane < LANES; lane++) begin
        assume (classified.lanes[lane].record_class == CLASS_NONE);
        assume (classified.lanes[lane].word[REC_INPUT_LSB+:INPUT_W] == REC_CODE_FRAME);
      end
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (classified.lanes[lane].record_class == CLASS_RAW) begin
        assume (classified.lanes[lane].word[REC_INPUT_LSB+:INPUT_W] < INPUT_W'(NUM_DATA_INPUTS));
      end
    end
    // Identities never wrap within the proof
    assume (next_id < ID_W'((1 << ID_W) - LANES - 1));
    if (kept[0]) assume (classified.lanes[0].slot == next_id);
    if (kept[1]) assume (classified.lanes[1].slot == next_id + ID_W'(kept[0]));
  end

  always_ff @(posedge clk) begin
    next_id <= next_id + ID_W'(kept[0]) + ID_W'(kept[1]);
  end

  // Groups opened, by the grouping rule, against those closed
  logic [1:0] opened_now;
  logic [TALLY_W-1:0] opened = '0;
  logic [TALLY_W-1:0] closed = '0;
  logic [1:0] closed_now;

  always_comb begin
    logic open_before;
    logic [SLOT_W-1:0] slot_before;
    opened_now  = '0;
    open_before = u_group.group.open;
    slot_before = u_group.group.mapped_slot;
    if (!classified.frame_start) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (kept[lane]) begin
          if (!(open_before && classified.lanes[lane].mapped_slot == slot_before)) begin
            opened_now = opened_now + 1'b1;
          end
          open_before = 1'b1;
          slot_before = classified.lanes[lane].mapped_slot;
        end
      end
    end
    closed_now = 2'(grouped.tokens[0].kind == TOKEN_EVENT)
        + 2'(grouped.tokens[1].kind == TOKEN_EVENT) + grouped.closed[SIFT_CNT_MULTI_DROP];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      opened <= '0;
      closed <= '0;
    end else begin
      opened <= opened + TALLY_W'(opened_now);
      closed <= closed + TALLY_W'(closed_now);
    end
  end

  // Groups on the decoy tap, one cycle after they close, against those
  // closed: every closed group reaches the tap exactly once
  logic [TALLY_W-1:0] tapped = '0;
  logic [1:0] tapped_now;
  logic [1:0] closed_before = '0;

  assign tapped_now = 2'(tap_groups[0].valid) + 2'(tap_groups[1].valid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tapped <= '0;
      closed_before <= '0;
    end else begin
      tapped <= tapped + TALLY_W'(tapped_now);
      closed_before <= closed_now;
    end
  end

  // Events handed to the packer against those in pushed words
  logic [TALLY_W-1:0] events_in = '0;
  logic [TALLY_W-1:0] events_out = '0;
  logic [TALLY_W-1:0] events_in_now;
  logic [TALLY_W-1:0] events_out_now;

  // Identities of the events in the pushed words, in order
  logic [ID_W-1:0] last_out = '0;
  logic last_out_valid = 1'b0;
  logic [ID_W-1:0] last_next;
  logic last_next_valid;
  logic order_ok;

  always_comb begin
    events_in_now  = '0;
    events_out_now = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      events_in_now += TALLY_W'(grouped.tokens[lane].kind == TOKEN_EVENT);
    end
    last_next = last_out;
    last_next_valid = last_out_valid;
    order_ok = 1'b1;
    for (int port = 0; port < QUEUE_PORTS; port++) begin
      if (push_valid[port] && push_entry[port].word[REC_INPUT_LSB+:INPUT_W] == REC_CODE_SIFT) begin
        logic [SIFT_COUNT_W-1:0] last_index;
        logic [ID_W-1:0] id;
        last_index = push_entry[port].word[SIFT_WORD_COUNT_LSB+:SIFT_COUNT_W];
        events_out_now += TALLY_W'(last_index) + 1'b1;
        id = push_entry[port].word[SIFT_WORD_SLOT_LSB+:ID_W];
        for (int n = 0; n < SIFT_EVENTS; n++) begin
          if (n > 0) begin
            logic [SIFT_DELTA_W-1:0] delta;
            delta = push_entry[port].word[SIFT_WORD_DELTA1_LSB-(n-1)*SIFT_DELTA_W+:SIFT_DELTA_W];
            id = id + ID_W'(delta);
          end
          if (n <= int'(last_index)) begin
            if (last_next_valid && id <= last_next) order_ok = 1'b0;
            last_next = id;
            last_next_valid = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events_in <= '0;
      events_out <= '0;
      last_out_valid <= 1'b0;
    end else begin
      events_in <= events_in + events_in_now;
      events_out <= events_out + events_out_now;
      last_out <= last_next;
      last_out_valid <= last_next_valid;
    end
  end

  // Identities held inside, in stream order: the open word, the tokens and
  // the open group lie between the last event out and the next identity
  logic chain_ok;

  always_comb begin
    logic [ID_W-1:0] floor;
    logic floor_valid;
    logic [ID_W-1:0] sum;
    word_state_t word_state;
    word_state = u_pack.word_state;
    floor = last_out;
    floor_valid = last_out_valid;
    chain_ok = 1'b1;
    if (word_state.open) begin
      if (floor_valid && word_state.fields.first_slot <= floor) chain_ok = 1'b0;
      sum = word_state.fields.first_slot;
      for (int n = 1; n < SIFT_EVENTS; n++) begin
        if (n <= int'(word_state.fields.last_index)) begin
          if (word_state.fields.delta[n-1] == '0) chain_ok = 1'b0;
          if (sum + ID_W'(word_state.fields.delta[n-1]) <= sum) chain_ok = 1'b0;
          sum = sum + ID_W'(word_state.fields.delta[n-1]);
        end
      end
      if (sum != word_state.last_slot) chain_ok = 1'b0;
      if (word_state.fields.last_index == SIFT_COUNT_W'(SIFT_EVENTS - 1)) chain_ok = 1'b0;
      floor = word_state.last_slot;
      floor_valid = 1'b1;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (grouped.tokens[lane].kind == TOKEN_EVENT) begin
        if (floor_valid && grouped.tokens[lane].event_data.slot <= floor) chain_ok = 1'b0;
        floor = grouped.tokens[lane].event_data.slot;
        floor_valid = 1'b1;
      end
    end
    if (u_group.group.open) begin
      if (floor_valid && u_group.group.event_data.slot <= floor) chain_ok = 1'b0;
      floor = u_group.group.event_data.slot;
      floor_valid = 1'b1;
    end
    if (floor_valid && floor >= next_id) chain_ok = 1'b0;
  end

  // Words into and out of the queue
  int unsigned pushed;
  int unsigned popped;

  always_comb begin
    pushed = 0;
    for (int port = 0; port < QUEUE_PORTS; port++) pushed += int'(write_valid[port]);
    popped = int'(pop_valid[0]) + int'(pop_valid[1]);
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // Properties
      if (PROVE_QUEUE) begin
        assert (int'(fill) + pushed - popped <= QUEUE_DEPTH);
      end
      if (PROVE_ORDER) begin
        assert (events_in - events_out == TALLY_W'(word_events));
        assert (opened - closed - TALLY_W'(closed_now) == TALLY_W'(group_open));
        assert (order_ok);
        assert (chain_ok);
        assert (tapped_now == closed_before);
        assert (tapped + TALLY_W'(tapped_now) == closed);
        assert (!tap_groups[1].valid || tap_groups[0].valid);
      end
    end
  end

endmodule
