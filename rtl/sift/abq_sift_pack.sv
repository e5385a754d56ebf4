// Packing stage of the sifting unit. The tokens of a cycle are taken in
// stream order: an event joins the open word, which closes when full or ahead
// of a delta of 256 or more, and a raw record, a frame start or the end of a
// run closes the word ahead of itself. Squashed events take their bits from
// the xorshift generator, stepped once per squashed event in order. Up to four
// words a cycle go to the output queue in order, and the closed groups go to
// the decoy tap with the frame starts and ends of run among them.
module abq_sift_pack (
    input logic clk,
    input logic rst_n,
    input abq_sift_pkg::grouped_t grouped,
    input logic passed_frame_start,
    input logic passed_run_end,
    output logic [abq_sift_pkg::QUEUE_PORTS-1:0] push_valid,
    output abq_sift_pkg::queue_entry_t [abq_sift_pkg::QUEUE_PORTS-1:0] push_entry,
    output logic push_run_end,
    output abq_sift_pkg::increments_t closed_counts,
    output logic word_open,
    output logic [abq_pkg::SIFT_COUNT_W:0] word_events,
    output abq_sift_pkg::tap_group_t [abq_pkg::LANES-1:0] tap_groups,
    output logic tap_frame_start,
    output logic tap_run_end
);
  import abq_pkg::*;
  import abq_sift_pkg::*;

  localparam logic [SIFT_SEED_W-1:0] SEED_ZERO_LOAD = SIFT_SEED_W'(1);
  localparam logic [SLOT_W-1:0] DELTA_LIMIT = SLOT_W'(1 << SIFT_DELTA_W);
  localparam int unsigned POSITION_W = $clog2(CANDIDATES + 1);

  word_state_t word_state;
  word_state_t state_next;
  logic [SIFT_SEED_W-1:0] random;
  logic [SIFT_SEED_W-1:0] random_next;
  logic [SIFT_SEED_W-1:0] step_once;
  logic [SIFT_SEED_W-1:0] step_twice;
  logic [LANES-1:0][SIFT_EVENT_W-1:0] event_bits;
  logic [CANDIDATES-1:0] candidate_valid;
  logic [CANDIDATES-1:0] candidate_sifted;
  queue_entry_t [CANDIDATES-1:0] candidate;
  increments_t counts;

  function automatic word_state_t append(input word_state_t current, input logic [SLOT_W-1:0] slot,
                                         input logic [SIFT_CHECK_W-1:0] check,
                                         input logic [SIFT_EVENT_W-1:0] bits);
    word_state_t updated;
    logic [SIFT_COUNT_W-1:0] index;
    updated = current;
    if (!current.open) begin
      updated.fields = '0;
      updated.open = 1'b1;
      updated.fields.check = check;
      updated.fields.first_slot = slot;
      updated.fields.events[0] = bits;
    end else begin
      index = current.fields.last_index + 1'b1;
      updated.fields.last_index = index;
      updated.fields.delta[current.fields.last_index] = SIFT_DELTA_W'(slot - current.last_slot);
      updated.fields.events[index] = bits;
    end
    updated.last_slot = slot;
    return updated;
  endfunction

  // Generator: one or two steps for the squashed events of the cycle
  assign step_once  = xorshift(random);
  assign step_twice = xorshift(step_once);

  always_comb begin
    logic [SIFT_SEED_W-1:0] source;
    source = step_once;
    random_next = random;
    for (int lane = 0; lane < LANES; lane++) begin
      event_bits[lane] = {
        1'b0, grouped.tokens[lane].event_data.basis, grouped.tokens[lane].event_data.bit_value
      };
      if (grouped.tokens[lane].kind == TOKEN_EVENT && grouped.tokens[lane].event_data.multi) begin
        event_bits[lane] = {
          1'b1,
          grouped.tokens[lane].event_data.mixed ? source[1] : grouped.tokens[lane].event_data.basis,
          source[0]
        };
        random_next = source;
        source = step_twice;
      end
    end
    if (grouped.reload) begin
      random_next = grouped.seed == '0 ? SEED_ZERO_LOAD : grouped.seed;
    end
  end

  // Words of the cycle in stream order: per lane a closing word and a raw
  // record, then the word closed by a frame start or the end of a run, then
  // the frame start
  always_comb begin
    state_next = word_state;
    candidate_valid = '0;
    candidate_sifted = '0;
    candidate = '0;
    counts = grouped.closed;

    for (int lane = 0; lane < LANES; lane++) begin
      if (grouped.tokens[lane].kind == TOKEN_EVENT) begin
        counts[SIFT_CNT_EVENTS0+32'(event_bits[lane][1:0])] += INCREMENT_W'(1);
        if (state_next.open && grouped.tokens[lane].event_data.slot - state_next.last_slot >= DELTA_LIMIT) begin
          candidate_valid[2*lane] = 1'b1;
          candidate_sifted[2*lane] = 1'b1;
          candidate[2*lane].word = sifted_word(state_next.fields);
          state_next.open = 1'b0;
        end
        state_next = append(
          state_next,
          grouped.tokens[lane].event_data.slot,
          grouped.tokens[lane].event_data.check,
          event_bits[lane]
        );
        if (state_next.fields.last_index == SIFT_COUNT_W'(SIFT_EVENTS - 1)) begin
          candidate_valid[2*lane] = 1'b1;
          candidate_sifted[2*lane] = 1'b1;
          candidate[2*lane].word = sifted_word(state_next.fields);
          state_next.open = 1'b0;
        end
      end else if (grouped.tokens[lane].kind == TOKEN_RAW) begin
        candidate_valid[2*lane] = state_next.open;
        candidate_sifted[2*lane] = 1'b1;
        candidate[2*lane].word = sifted_word(state_next.fields);
        candidate_valid[2*lane+1] = 1'b1;
        candidate[2*lane+1].slot_class = grouped.tokens[lane].slot_class;
        candidate[2*lane+1].word = grouped.tokens[lane].word;
        state_next.open = 1'b0;
      end
    end

    if (grouped.frame_start || grouped.flush) begin
      candidate_valid[2*LANES] = state_next.open;
      candidate_sifted[2*LANES] = 1'b1;
      candidate[2*LANES].word = sifted_word(state_next.fields);
      state_next.open = 1'b0;
    end

    candidate_valid[2*LANES+1] = grouped.frame_start;
    candidate[2*LANES+1].frame_first = 1'b1;
    candidate[2*LANES+1].slot_class = grouped.tokens[0].slot_class;
    candidate[2*LANES+1].word = grouped.tokens[0].word;
    candidate_valid[2*LANES+2] = grouped.frame_start;
    candidate[2*LANES+2].slot_class = grouped.tokens[1].slot_class;
    candidate[2*LANES+2].word = grouped.tokens[1].word;

    for (int index = 0; index < CANDIDATES; index++) begin
      if (candidate_valid[index] && candidate_sifted[index]) begin
        counts[SIFT_CNT_WORDS] += INCREMENT_W'(1);
      end
    end
  end

  // The end of a run follows the words of its cycle
  assign push_run_end = grouped.run_end;

  // Packing of the candidates onto the queue ports, in order
  always_comb begin
    logic [POSITION_W-1:0] position;
    position   = '0;
    push_valid = '0;
    push_entry = '0;
    for (int index = 0; index < CANDIDATES; index++) begin
      if (candidate_valid[index]) begin
        for (int port = 0; port < QUEUE_PORTS; port++) begin
          if (position == POSITION_W'(port)) begin
            push_valid[port] = 1'b1;
            push_entry[port] = candidate[index];
          end
        end
        position = position + 1'b1;
      end
    end
  end

  // Decoy tap: the groups closed in the cycle, lane 0 first, each with the
  // basis its event takes, and the frame start or end of run that closed
  // them or passed straight through
  tap_group_t [LANES-1:0] closed_group;
  tap_group_t [LANES-1:0] tap_next;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      closed_group[lane].valid = grouped.tokens[lane].kind == TOKEN_EVENT
          || grouped.tokens[lane].dropped;
      closed_group[lane].slot_class = grouped.tokens[lane].event_data.slot_class;
      if (grouped.tokens[lane].dropped) begin
        closed_group[lane].kind  = TAP_CODE_DROPPED;
        closed_group[lane].basis = grouped.tokens[lane].event_data.basis;
      end else begin
        closed_group[lane].kind = grouped.tokens[lane].event_data.multi ?
            TAP_CODE_SQUASHED : TAP_CODE_EVENT;
        closed_group[lane].basis = event_bits[lane][1];
      end
    end
    tap_next = closed_group;
    if (!closed_group[0].valid) begin
      tap_next[0] = closed_group[1];
      tap_next[1].valid = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tap_frame_start <= 1'b0;
      tap_run_end <= 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        tap_groups[lane].valid <= 1'b0;
      end
    end else begin
      tap_frame_start <= grouped.frame_start || passed_frame_start;
      tap_run_end <= grouped.run_end || passed_run_end;
      for (int lane = 0; lane < LANES; lane++) begin
        tap_groups[lane].valid <= tap_next[lane].valid;
      end
    end
    for (int lane = 0; lane < LANES; lane++) begin
      tap_groups[lane].kind <= tap_next[lane].kind;
      tap_groups[lane].slot_class <= tap_next[lane].slot_class;
      tap_groups[lane].basis <= tap_next[lane].basis;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_state.open <= 1'b0;
      random <= SEED_ZERO_LOAD;
      closed_counts <= '0;
    end else begin
      word_state.open <= state_next.open;
      random <= random_next;
      closed_counts <= counts;
    end
    word_state.last_slot <= state_next.last_slot;
    word_state.fields <= state_next.fields;
  end

  assign word_open = word_state.open;
  assign word_events = word_state.open ? (abq_pkg::SIFT_COUNT_W + 1)'(word_state.fields.last_index) + 1'b1 : '0;

endmodule
