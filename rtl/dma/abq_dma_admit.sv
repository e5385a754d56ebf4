// Record admission: ring and buffer room, drop markers, ring positions, buffer slots and bursts.
// Each cycle takes up to two record words plus a pending drop marker, admits the longest prefix
// that fits (a frame start is taken whole or not at all) and plans where every word lands.
// Ring room is recomputed from RING_RD every cycle in a three-stage pipeline, less the words
// admitted meanwhile, so it is never more than the room that RING_RD gave three cycles before.
module abq_dma_admit
  import abq_dma_pkg::*;
#(
    parameter int unsigned BUFFER_BEATS = 512,
    parameter int unsigned CREDITS = 48,
    parameter int unsigned POS_W = 29,
    parameter int unsigned BLOCK_BYTES = RING_BLOCK_BYTES,
    localparam int unsigned BLOCK_WORDS = BLOCK_BYTES / WORD_BYTES,
    localparam int unsigned BLOCK_WORD_W = $clog2(BLOCK_WORDS),
    localparam int unsigned SLOT_INDEX_W = $clog2(BUFFER_BEATS),
    localparam int unsigned BLOCK_INDEX_W = POS_W - BLOCK_WORD_W
) (
    input logic clk,
    input logic rst_n,

    // Records from the slot map
    input logic [abq_pkg::LANES-1:0] rec_valid,
    input abq_pkg::record_t [abq_pkg::LANES-1:0] rec_word,
    input logic rec_frame_start,

    // Configuration
    input logic run,
    input logic [BLOCK_INDEX_W-1:0] size_blocks,
    input logic [POS_W-1:0] read_pos,
    input logic [TIMEOUT_W-1:0] irq_timeout,
    input logic [STAMP_W-1:0] now,

    // Error handling and restart
    input logic halt,
    input logic jump,
    input logic [POS_W-1:0] jump_pos,
    input logic loss_valid,
    input logic [DROP_W-1:0] loss_records,
    input marker_t loss_marker,

    // Resources handed back
    input logic slot_release,
    input logic credit_release,
    input logic [MARKER_COUNT_W-1:0] marker_release,

    // Beat plan for the packer, one cycle later
    output abq_pkg::record_t [2:0] pack_word,
    output logic [1:0] pack_beat_valid,
    output logic [1:0][SLOT_INDEX_W-1:0] pack_beat_slot,
    output half_sel_e [1:0] pack_beat_low,
    output half_sel_e [1:0] pack_beat_high,
    output half_sel_e pack_hold_load,
    output logic pack_desc_valid,
    output burst_t pack_desc,
    output logic run_end,

    // Reporting side
    output logic marker_push,
    output marker_t marker_value,
    output logic [DROP_W-1:0] records_admitted,

    // Drop counters and interrupt pulses
    output logic [DROP_W-1:0] drop_ring,
    output logic [DROP_W-1:0] drop_buffer,
    output logic [DROP_W-1:0] drop_bus,
    output logic ring_drop_pulse,
    output logic buffer_drop_pulse,

    output logic busy,
    output logic intake
);

  localparam int unsigned FREE_W = POS_W + 2;
  localparam int unsigned SLOT_COUNT_W = SLOT_INDEX_W + 1;
  localparam int unsigned CREDIT_W = $clog2(CREDITS + 1);
  localparam int unsigned SETTLE_CYCLES = 3;

  typedef enum logic [1:0] {
    REASON_NONE,
    REASON_RING,
    REASON_BUFFER,
    REASON_BUS
  } drop_reason_e;

  typedef struct packed {
    logic valid;
    logic [BURST_WORDS_W-1:0] words;
    logic [BURST_BEATS_W-1:0] beats;
    logic low_skip;
    logic [BURST_WORDS_W-1:0] records;
    logic [MARKER_COUNT_W-1:0] markers;
    logic [STAMP_W-1:0] stamp;
  } open_burst_t;

  // Input register
  logic [abq_pkg::LANES-1:0] in_valid;
  abq_pkg::record_t [abq_pkg::LANES-1:0] in_word;
  logic in_frame;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= '0;
      in_frame <= 1'b0;
    end else begin
      in_valid <= rec_valid;
      in_frame <= rec_frame_start && (&rec_valid);
    end
  end

  always_ff @(posedge clk) begin
    in_word <= rec_word;
  end

  // State
  logic [BLOCK_INDEX_W-1:0] pos_block;
  logic [BLOCK_WORD_W-1:0] pos_word;
  logic last_block;
  logic slot_open;
  logic [SLOT_INDEX_W-1:0] hold_slot;
  logic [SLOT_INDEX_W-1:0] write_slot;
  open_burst_t open_burst;
  logic [TIMEOUT_W-1:0] open_age;
  logic [SLOT_COUNT_W-1:0] slots_free;
  logic [CREDIT_W-1:0] credits_free;
  logic [MARKER_COUNT_W-1:0] marker_credits;
  logic marker_pending;
  marker_t marker_state;
  logic [1:0] settle;
  logic signed [FREE_W-1:0] ring_free;
  logic end_flush;

  // Candidate words: drop marker first, then the records in lane order
  logic [1:0] record_count;
  logic second_detection;
  logic marker_try;
  logic blocked;
  abq_pkg::record_t marker_word;
  abq_pkg::record_t first_record_word;
  abq_pkg::record_t [2:0] candidate;
  logic [2:0] word_marker;
  logic [2:0] word_record_end;
  logic [2:0] word_frame_first;
  logic [1:0] prefix_marker;
  logic [1:0] prefix_first;
  logic [1:0] prefix_second;

  assign blocked = halt || jump || (settle != '0);
  assign record_count = in_frame ? 2'd1 : 2'(in_valid[0]) + 2'(in_valid[1]);
  assign second_detection = !in_frame && (&in_valid);
  assign marker_try = marker_pending && !blocked && !end_flush && (record_count != 2'd0 || run);
  assign marker_word = abq_pkg::pack_drop(marker_state.reasons, marker_state.count);
  assign first_record_word = in_valid[0] ? in_word[0] : in_word[1];

  always_comb begin
    candidate[0] = marker_try ? marker_word : first_record_word;
    candidate[1] = marker_try ? first_record_word : in_word[1];
    candidate[2] = in_word[1];

    prefix_marker = 2'(marker_try);
    prefix_first = prefix_marker + (in_frame ? 2'd2 : 2'd1);
    prefix_second = prefix_first + 2'd1;

    word_marker = {2'b00, marker_try};
    word_record_end = '0;
    word_frame_first = '0;
    if (in_frame) begin
      word_frame_first[prefix_marker] = 1'b1;
      word_record_end[prefix_marker+2'd1] = 1'b1;
    end else begin
      if (record_count != 2'd0) word_record_end[prefix_marker] = 1'b1;
      if (second_detection) word_record_end[prefix_marker+2'd1] = 1'b1;
    end
  end

  // Room for the first j words, j = 1..3
  logic [2:0] new_slot;
  logic [2:0] new_burst;
  logic [3:0] ring_room;
  logic [3:0] buffer_room;
  logic [3:0] fits;
  logic [1:0] slots_need  [4];
  logic [1:0] bursts_need [4];

  always_comb begin
    new_slot[0] = !pos_word[0] || !slot_open;
    new_slot[1] = pos_word[0];
    new_slot[2] = !pos_word[0];
    new_burst[0] = !open_burst.valid;
    new_burst[1] = &pos_word;
    new_burst[2] = pos_word == BLOCK_WORD_W'(BLOCK_WORDS - 2);

    slots_need[0] = '0;
    bursts_need[0] = '0;
    ring_room[0] = 1'b1;
    buffer_room[0] = 1'b1;
    fits[0] = 1'b1;
    for (int j = 1; j <= 3; j++) begin
      slots_need[j] = slots_need[j-1] + 2'(new_slot[j-1]);
      bursts_need[j] = bursts_need[j-1] + 2'(new_burst[j-1]);
      ring_room[j] = !ring_free[FREE_W-1] && ring_free >= FREE_W'(j);
      buffer_room[j] = slots_free >= SLOT_COUNT_W'(slots_need[j])
          && credits_free >= CREDIT_W'(bursts_need[j])
          && (!marker_try || marker_credits != '0);
      fits[j] = !blocked && ring_room[j] && buffer_room[j];
    end
  end

  // Admission decision
  logic take_marker;
  logic take_first;
  logic take_second;
  logic [1:0] take_words;
  logic drop_first;
  logic drop_second;
  drop_reason_e reason_first;
  drop_reason_e reason_second;

  function automatic drop_reason_e reason_for(input logic bus, input logic ring);
    if (bus) return REASON_BUS;
    if (ring) return REASON_RING;
    return REASON_BUFFER;
  endfunction

  always_comb begin
    take_marker = marker_try && fits[1];
    take_first = record_count != 2'd0 && (!marker_try || take_marker) && fits[prefix_first];
    take_second = second_detection && take_first && fits[prefix_second];
    take_words = take_second ? prefix_second :
                 take_first  ? prefix_first  :
                 take_marker ? 2'd1 : 2'd0;
    drop_first = record_count != 2'd0 && !take_first;
    drop_second = second_detection && !take_second;
    reason_first = drop_first ? reason_for(halt, blocked || !ring_room[prefix_first]) : REASON_NONE;
    reason_second = drop_second ? reason_for(halt, blocked || !ring_room[prefix_second]) :
        REASON_NONE;
  end

  // Drops of this cycle by reason
  logic [1:0] drops_ring;
  logic [1:0] drops_buffer;
  logic [1:0] drops_bus;
  logic [1:0] drops_total;
  logic [REASON_W-1:0] drop_reasons;

  always_comb begin
    drops_ring = 2'(reason_first == REASON_RING) + 2'(reason_second == REASON_RING);
    drops_buffer = 2'(reason_first == REASON_BUFFER) + 2'(reason_second == REASON_BUFFER);
    drops_bus = 2'(reason_first == REASON_BUS) + 2'(reason_second == REASON_BUS);
    drops_total = 2'(drop_first) + 2'(drop_second);
    drop_reasons = '0;
    drop_reasons[abq_pkg::DROP_RING_FULL] = drops_ring != 2'd0;
    drop_reasons[abq_pkg::DROP_BUFFER_FULL] = drops_buffer != 2'd0;
    drop_reasons[abq_pkg::DROP_BUS_ERROR] = drops_bus != 2'd0;
  end

  // Bursts: close at the end of each block, or on a flush
  logic [BLOCK_WORD_W-1:0] word_offset[3];
  logic [2:0] word_odd;
  open_burst_t open_next;
  logic opened;
  logic block_close;
  logic flush;
  logic last_word_even;
  logic desc_valid;
  burst_t desc;

  always_comb begin
    for (int i = 0; i < 3; i++) begin
      word_offset[i] = pos_word + BLOCK_WORD_W'(i);
      word_odd[i] = word_offset[i][0];
    end

    open_next = open_burst;
    opened = 1'b0;
    block_close = 1'b0;
    desc_valid = 1'b0;
    desc = '0;
    for (int i = 0; i < 3; i++) begin
      if (2'(i) < take_words) begin
        if (!open_next.valid) begin
          open_next = '{
              valid: 1'b1,
              words: '0,
              beats: '0,
              low_skip: word_odd[i],
              records: '0,
              markers: '0,
              stamp: now
          };
          opened = 1'b1;
        end
        open_next.words   = open_next.words + 1'b1;
        open_next.beats   = open_next.beats + BURST_BEATS_W'(new_slot[i]);
        open_next.records = open_next.records + BURST_WORDS_W'(word_record_end[i]);
        open_next.markers = open_next.markers + MARKER_COUNT_W'(word_marker[i]);
        if (&word_offset[i]) begin
          desc = '{
              words: open_next.words,
              beats: open_next.beats,
              low_skip: open_next.low_skip,
              high_skip: 1'b0,
              split_end: word_frame_first[i],
              records: open_next.records,
              markers: open_next.markers,
              stamp: open_next.stamp
          };
          desc_valid = 1'b1;
          block_close = 1'b1;
          open_next.valid = 1'b0;
        end
      end
    end

    // A flush waits a cycle when a block closes, so at most one burst closes per cycle
    case (take_words)
      2'd1: last_word_even = !word_odd[0];
      2'd2: last_word_even = !word_odd[1];
      2'd3: last_word_even = !word_odd[2];
      default: last_word_even = slot_open;
    endcase
    flush = open_next.valid && !block_close && !halt
        && (!run || end_flush || (open_burst.valid ? open_age : '0) >= irq_timeout);
    if (flush) begin
      desc = '{
          words: open_next.words,
          beats: open_next.beats,
          low_skip: open_next.low_skip,
          high_skip: last_word_even,
          split_end: 1'b0,
          records: open_next.records,
          markers: open_next.markers,
          stamp: open_next.stamp
      };
      desc_valid = 1'b1;
      open_next.valid = 1'b0;
    end
  end

  // Run ends. The run state falls in the cycle after the run's last record, which is taken in
  // that cycle, and the open burst is flushed with it. When a block closes in that cycle the
  // flush waits one cycle, in which the run state may already be up again, so end_flush holds
  // the flush and any drop marker off. run_end follows it, after the run's last burst has
  // formed, for a run that wrote at least one word.
  logic run_before;
  logic run_fall;
  logic run_words;

  assign run_fall = run_before && !run;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_before <= 1'b0;
      run_words <= 1'b0;
      end_flush <= 1'b0;
      run_end <= 1'b0;
    end else begin
      run_before <= run;
      run_words <= !run_fall && (run_words || take_words != 2'd0);
      end_flush <= run_fall && (run_words || take_words != 2'd0);
      run_end <= end_flush;
    end
  end

  // Beat plan: slots of the words and the halves they fill
  logic [1:0] beat_valid;
  logic [1:0][SLOT_INDEX_W-1:0] beat_slot;
  half_sel_e [1:0] beat_low;
  half_sel_e [1:0] beat_high;
  half_sel_e hold_load;
  logic slot_open_next;
  logic [SLOT_INDEX_W-1:0] hold_slot_next;
  logic [SLOT_INDEX_W-1:0] slot_alloc;
  logic [1:0] slots_used;

  function automatic half_sel_e word_half(input logic [1:0] index);
    return half_sel_e'(HALF_WORD0 + 3'(index));
  endfunction

  always_comb begin
    logic beat;
    beat = 1'b0;
    beat_valid = '0;
    beat_slot = '0;
    beat_low = '{default: HALF_NONE};
    beat_high = '{default: HALF_NONE};
    hold_load = HALF_NONE;
    slot_open_next = slot_open;
    hold_slot_next = hold_slot;
    slot_alloc = write_slot;

    for (int i = 0; i < 3; i++) begin
      if (2'(i) < take_words) begin
        if (word_odd[i]) begin
          // Upper half closes the slot
          beat_valid[beat] = 1'b1;
          beat_high[beat]  = word_half(2'(i));
          if (i == 0 && slot_open) begin
            beat_slot[beat] = hold_slot;
            beat_low[beat]  = HALF_HOLD;
          end else if (i == 0) begin
            beat_slot[beat] = slot_alloc;
            slot_alloc = slot_alloc + 1'b1;
          end else begin
            beat_slot[beat] = hold_slot_next;
            beat_low[beat]  = word_half(2'(i - 1));
          end
          beat = 1'b1;
          slot_open_next = 1'b0;
        end else begin
          // Lower half opens a slot
          hold_slot_next = slot_alloc;
          slot_alloc = slot_alloc + 1'b1;
          slot_open_next = 1'b1;
        end
      end
    end

    // A flush writes the open slot with its lower half only
    if (slot_open_next) begin
      if (flush) begin
        beat_valid[beat] = 1'b1;
        beat_slot[beat]  = hold_slot_next;
        beat_low[beat]   = take_words == 2'd0 ? HALF_HOLD : word_half(take_words - 2'd1);
        slot_open_next   = 1'b0;
      end else if (take_words != 2'd0) begin
        hold_load = word_half(take_words - 2'd1);
      end
    end

    slots_used = 2'(slot_alloc - write_slot);
  end

  // Next ring position; the ring ends on a block boundary
  logic [BLOCK_WORD_W:0] offset_sum;
  logic crossing;
  logic [BLOCK_INDEX_W-1:0] block_next;
  logic next_block_last;

  always_comb begin
    offset_sum = {1'b0, pos_word} + (BLOCK_WORD_W + 1)'(take_words);
    crossing = offset_sum[BLOCK_WORD_W];
    next_block_last = pos_block + BLOCK_INDEX_W'(2) == size_blocks;
    block_next = !crossing ? pos_block : last_block ? '0 : pos_block + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || jump) begin
      pos_block <= rst_n ? jump_pos[POS_W-1:BLOCK_WORD_W] : '0;
      pos_word <= rst_n ? jump_pos[BLOCK_WORD_W-1:0] : '0;
      last_block <= rst_n ? jump_pos[POS_W-1:BLOCK_WORD_W] == size_blocks - 1'b1 : size_blocks == 1;
      slot_open <= 1'b0;
      hold_slot <= '0;
      write_slot <= '0;
      open_burst.valid <= 1'b0;
      open_age <= '0;
      slots_free <= SLOT_COUNT_W'(BUFFER_BEATS);
      credits_free <= CREDIT_W'(CREDITS);
      marker_credits <= MARKER_COUNT_W'(MARKER_DEPTH);
      settle <= 2'(SETTLE_CYCLES);
    end else begin
      pos_block <= block_next;
      pos_word  <= offset_sum[BLOCK_WORD_W-1:0];
      if (crossing) last_block <= last_block ? size_blocks == 1 : next_block_last;
      slot_open <= slot_open_next;
      hold_slot <= hold_slot_next;
      write_slot <= slot_alloc;
      open_burst.valid <= open_next.valid;
      if (!open_next.valid) open_age <= '0;
      else if (opened) open_age <= TIMEOUT_W'(1);
      else if (open_age != '1) open_age <= open_age + 1'b1;
      slots_free <= slots_free - SLOT_COUNT_W'(slots_used) + SLOT_COUNT_W'(slot_release);
      credits_free <= credits_free - CREDIT_W'(bursts_need[take_words]) + CREDIT_W'(credit_release);
      marker_credits <= marker_credits - MARKER_COUNT_W'(take_marker) + marker_release;
      if (settle != '0) settle <= settle - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    open_burst.words <= open_next.words;
    open_burst.beats <= open_next.beats;
    open_burst.low_skip <= open_next.low_skip;
    open_burst.records <= open_next.records;
    open_burst.markers <= open_next.markers;
    open_burst.stamp <= open_next.stamp;
  end

  // Ring room pipeline: free = (RING_RD - position - 1) mod size, less the words taken since
  logic signed [FREE_W-1:0] diff_a;
  logic signed [FREE_W-1:0] diff_b;
  logic bad_a;
  logic bad_b;
  logic [1:0] taken_a;
  logic [2:0] taken_b;
  logic [POS_W-1:0] position;
  logic [POS_W-1:0] size_words;

  assign position   = {pos_block, pos_word};
  assign size_words = {size_blocks, BLOCK_WORD_W'(0)};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_free <= '0;
    end else begin
      ring_free <= bad_b ? '0 : diff_b - FREE_W'(taken_b) - FREE_W'(take_words);
    end
  end

  always_ff @(posedge clk) begin
    diff_a  <= FREE_W'(read_pos) - FREE_W'(position) - FREE_W'(1);
    bad_a   <= size_blocks == '0 || read_pos >= size_words;
    taken_a <= take_words;
    diff_b  <= diff_a < 0 ? diff_a + FREE_W'(size_words) : diff_a;
    bad_b   <= bad_a;
    taken_b <= 3'(taken_a) + 3'(take_words);
  end

  // Drop marker state
  logic [DROP_W+1:0] count_sum;

  always_comb begin
    count_sum = {2'b00, take_marker ? DROP_W'(0) : marker_state.count} + (DROP_W + 2)'(drops_total)
        + (loss_valid ? (DROP_W + 2)'(loss_marker.count) : '0);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marker_pending <= 1'b0;
      marker_state   <= '0;
    end else begin
      marker_pending <= (marker_pending && !take_marker) || drops_total != 2'd0 || loss_valid;
      marker_state.reasons <= (take_marker ? '0 : marker_state.reasons) | drop_reasons
          | (loss_valid ? loss_marker.reasons : '0);
      marker_state.count <= count_sum[DROP_W+1:DROP_W] != 2'b00 ? '1 : count_sum[DROP_W-1:0];
    end
  end

  // Counters
  logic [DROP_W+1:0] bus_sum;

  assign bus_sum = {2'b00, drop_bus} + (DROP_W + 2)'(drops_bus)
      + (loss_valid ? {2'b00, loss_records} : '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_ring <= '0;
      drop_buffer <= '0;
      drop_bus <= '0;
      ring_drop_pulse <= 1'b0;
      buffer_drop_pulse <= 1'b0;
      records_admitted <= '0;
      marker_push <= 1'b0;
    end else begin
      drop_ring <= add_saturate(drop_ring, DROP_W'(drops_ring));
      drop_buffer <= add_saturate(drop_buffer, DROP_W'(drops_buffer));
      drop_bus <= bus_sum[DROP_W+1:DROP_W] != 2'b00 ? '1 : bus_sum[DROP_W-1:0];
      ring_drop_pulse <= drops_ring != 2'd0;
      buffer_drop_pulse <= drops_buffer != 2'd0;
      records_admitted <= records_admitted + DROP_W'(take_first) + DROP_W'(take_second);
      marker_push <= take_marker;
    end
  end

  always_ff @(posedge clk) begin
    marker_value <= marker_state;
  end

  // Plan for the packer
  always_ff @(posedge clk) begin
    if (!rst_n || jump) begin
      pack_beat_valid <= '0;
      pack_hold_load  <= HALF_NONE;
      pack_desc_valid <= 1'b0;
    end else begin
      pack_beat_valid <= beat_valid;
      pack_hold_load  <= hold_load;
      pack_desc_valid <= desc_valid;
    end
  end

  always_ff @(posedge clk) begin
    pack_word <= candidate;
    pack_beat_slot <= beat_slot;
    pack_beat_low <= beat_low;
    pack_beat_high <= beat_high;
    pack_desc <= desc;
  end

  assign busy = in_valid != '0 || open_burst.valid || slot_open || pack_beat_valid != '0
      || pack_desc_valid || marker_push;

  // Records at the port and a marker about to go in, for the registered IDLE
  assign intake = rec_valid != '0 || marker_try;

endmodule
