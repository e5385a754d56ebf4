// Ring proof harness: the DMA's admission, AXI engine and report units
module abq_dma_formal
  import abq_dma_pkg::*;
#(
    parameter int unsigned POS_W = 4,
    parameter int unsigned BLOCK_BYTES = 32,
    parameter int unsigned BUFFER_BEATS = 4,
    parameter int unsigned MAX_BURSTS = 2,
    // Groups this task asserts: bit 0 the property, 1 admission, 2 bursts, 3 the bus
    parameter logic [3:0] PROVE = '1,
    parameter bit COVER = 1'b0
) (
    input logic clk,

    // Records and firmware
    input logic [1:0] rec_valid,
    input logic rec_frame_start,
    input logic run,
    input logic [TIMEOUT_W-1:0] irq_timeout,
    input logic [1:0] size_choice,
    input logic wb_upper,

    // Reports and errors
    input logic wb_enable,
    input logic [IRQ_COUNT_W-1:0] irq_count,
    input logic error_clear,

    // Host
    input logic host_move,
    input logic [POS_W-1:0] host_target,

    // Buffer and subordinate
    input logic [1:0] bank_busy,
    input logic awready,
    input logic wready,
    input logic bvalid_free,
    input logic [1:0] bresp
);

  localparam int unsigned BLOCK_WORDS = BLOCK_BYTES / 8;
  localparam int unsigned BLOCK_WORD_W = $clog2(BLOCK_WORDS);
  localparam int unsigned BLOCK_BYTE_W = $clog2(BLOCK_BYTES);
  localparam int unsigned BLOCK_BEATS = BLOCK_BYTES / 16;
  localparam int unsigned BLOCK_INDEX_W = POS_W - BLOCK_WORD_W;
  localparam int unsigned CREDITS = BUFFER_BEATS / BLOCK_BEATS + MAX_BURSTS;
  localparam int unsigned DESC_PTR_W = $clog2(CREDITS);
  localparam int unsigned SLOT_W = $clog2(MAX_BURSTS);
  localparam int unsigned COUNT_W = SLOT_W + 1;
  localparam int unsigned DIST_W = POS_W + 2;
  localparam int unsigned ROOM_W = DIST_W + 2;
  localparam int unsigned PLACES = W_FIFO_DEPTH + 1;
  localparam logic [39:0] RING_BASE = 40'h12_3456_7800;
  localparam logic [39:0] WB_BASE = 40'h12_3456_9000;

  typedef logic [POS_W-1:0] pos_t;
  typedef logic [DIST_W-1:0] dist_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic signed [ROOM_W-1:0] room_t;

  // Words from one position forward to another
  function automatic dist_t ahead(input pos_t from, input pos_t to, input pos_t length);
    dist_t diff;
    diff = dist_t'(to) - dist_t'(from);
    return diff[DIST_W-1] ? diff + dist_t'(length) : diff;
  endfunction

  function automatic pos_t ring_add(input pos_t from, input dist_t words, input pos_t length);
    dist_t sum;
    sum = dist_t'(from) + words;
    if (sum >= dist_t'(length)) sum = sum - dist_t'(length);
    if (sum >= dist_t'(length)) sum = sum - dist_t'(length);
    return pos_t'(sum);
  endfunction

  // A position no further ahead than a limit
  function automatic logic in_reach(input pos_t from, input pos_t position, input pos_t limit,
                                    input pos_t length);
    return position < length && ahead(from, position, length) <= ahead(from, limit, length);
  endfunction

  function automatic logic well_formed(input burst_t burst);
    return burst.words != '0 && burst.words <= BURST_WORDS_W'(BLOCK_WORDS)
        && BURST_WORDS_W'(burst.beats)
           == (BURST_WORDS_W'(burst.low_skip) + burst.words + 1'b1) >> 1
        && burst.high_skip == (BURST_WORDS_W'(burst.low_skip) + burst.words) % 2 == 1;
  endfunction

  // A burst starts on the half it skips to and stays inside its block
  function automatic logic placed(input burst_t burst, input pos_t start);
    return start[0] == burst.low_skip
        && BURST_WORDS_W'(start[BLOCK_WORD_W-1:0]) + burst.words <= BURST_WORDS_W'(BLOCK_WORDS);
  endfunction

  function automatic logic [DESC_PTR_W-1:0] desc_add(input logic [DESC_PTR_W-1:0] pointer,
                                                     input logic [DESC_PTR_W:0] count);
    logic [DESC_PTR_W+1:0] sum;
    sum = (DESC_PTR_W + 2)'(pointer) + (DESC_PTR_W + 2)'(count);
    if (sum >= (DESC_PTR_W + 2)'(CREDITS)) sum = sum - (DESC_PTR_W + 2)'(CREDITS);
    return DESC_PTR_W'(sum);
  endfunction

  // Reset in the first two cycles
  logic [1:0] reset_count = '0;
  logic rst_n;

  assign rst_n = reset_count == 2'd2;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_count <= reset_count + 1'b1;
  end

  // Ring of one to three blocks, taken in the first reset cycle
  logic [BLOCK_INDEX_W-1:0] size_blocks;
  pos_t size;

  always_ff @(posedge clk) begin
    if (reset_count == 2'd0) begin
      size_blocks <= size_choice == '0 ? BLOCK_INDEX_W'(1) : BLOCK_INDEX_W'(size_choice);
    end
  end

  assign size = {size_blocks, BLOCK_WORD_W'(0)};

  // Units
  logic halt;
  logic jump;
  pos_t resume_pos;
  pos_t host_rd;
  pos_t ring_wr;
  logic credit_release;
  logic loss_valid;
  logic [MARKER_COUNT_W-1:0] marker_release;
  logic wb_request;
  logic wb_taken;
  logic marker_push;
  marker_t marker_value;
  logic [DROP_W-1:0] records_admitted;
  logic slot_release;
  logic pack_desc_valid;
  burst_t pack_desc;
  logic run_end;
  logic b_event;
  logic [1:0] b_resp;
  issued_t b_entry;
  logic [$clog2(MAX_BURSTS + 1)-1:0] outstanding;
  logic bus_quiet;
  logic [DROP_W-1:0] loss_records;
  marker_t loss_marker;

  abq_dma_admit #(
      .BUFFER_BEATS(BUFFER_BEATS),
      .CREDITS(CREDITS),
      .POS_W(POS_W),
      .BLOCK_BYTES(BLOCK_BYTES)
  ) u_admit (
      .clk(clk),
      .rst_n(rst_n),
      .rec_valid(rec_valid),
      .rec_word('0),
      .rec_frame_start(rec_frame_start),
      .run(run),
      .size_blocks(size_blocks),
      .read_pos(host_rd),
      .irq_timeout(irq_timeout),
      .now('0),
      .halt(halt),
      .jump(jump),
      .jump_pos(resume_pos),
      .loss_valid(loss_valid),
      .loss_records(loss_records),
      .loss_marker(loss_marker),
      .slot_release(slot_release),
      .credit_release(credit_release),
      .marker_release(marker_release),
      .pack_word(),
      .pack_beat_valid(),
      .pack_beat_slot(),
      .pack_beat_low(),
      .pack_beat_high(),
      .pack_hold_load(),
      .pack_desc_valid(pack_desc_valid),
      .pack_desc(pack_desc),
      .run_end(run_end),
      .marker_push(marker_push),
      .marker_value(marker_value),
      .records_admitted(records_admitted),
      .drop_ring(),
      .drop_buffer(),
      .drop_bus(),
      .ring_drop_pulse(),
      .buffer_drop_pulse(),
      .busy(),
      .intake()
  );

  abq_axi_wr_if axi ();

  abq_dma_axi #(
      .BUFFER_BEATS(BUFFER_BEATS),
      .MAX_BURSTS(MAX_BURSTS),
      .CREDITS(CREDITS),
      .POS_W(POS_W)
  ) u_axi (
      .clk(clk),
      .rst_n(rst_n),
      .desc_push(pack_desc_valid),
      .desc_data(pack_desc),
      .ring_base(RING_BASE),
      .size_words(size),
      .halt(halt),
      .jump(jump),
      .jump_pos(resume_pos),
      .wb_request(wb_request),
      .wb_addr({WB_BASE[39:4], wb_upper}),
      .wb_pos(ring_wr),
      .wb_taken(wb_taken),
      .bank_busy(bank_busy),
      .bank_read(),
      .read_row(),
      .bank_rdata('0),
      .axi(axi),
      .b_event(b_event),
      .b_resp(b_resp),
      .b_entry(b_entry),
      .slot_release(slot_release),
      .outstanding(outstanding),
      .bus_quiet(bus_quiet),
      .busy()
  );

  abq_dma_report #(
      .POS_W  (POS_W),
      .CREDITS(CREDITS)
  ) u_report (
      .clk(clk),
      .rst_n(rst_n),
      .b_event(b_event),
      .b_resp(b_resp),
      .b_entry(b_entry),
      .ring_base(RING_BASE),
      .size_words(size),
      .wb_enable(wb_enable),
      .wb_addr({WB_BASE[39:4], wb_upper}),
      .irq_count(irq_count),
      .irq_timeout(irq_timeout),
      .error_clear(error_clear),
      .restart(1'b0),
      .now('0),
      .marker_push(marker_push),
      .marker_value(marker_value),
      .records_admitted(records_admitted),
      .burst_formed(pack_desc_valid),
      .run_end(run_end),
      .bus_quiet(bus_quiet),
      .wb_request(wb_request),
      .wb_taken(wb_taken),
      .ring_wr(ring_wr),
      .ring_pulse(),
      .error(),
      .error_pulse(),
      .error_resp(),
      .error_addr(),
      .halt(halt),
      .jump(jump),
      .jump_pos(resume_pos),
      .loss_valid(loss_valid),
      .loss_records(loss_records),
      .loss_marker(loss_marker),
      .credit_release(credit_release),
      .marker_release(marker_release),
      .busy()
  );

  // Error state and completed position, as the invariants name them
  typedef enum logic [1:0] {
    STATE_RUN,
    STATE_COLLECT,
    STATE_GATHER,
    STATE_HALT
  } state_e;

  state_e state;
  pos_t   complete;

  assign state = state_e'(u_report.state);
  assign complete = u_report.complete_raw;

  // Host: RING_RD moves forward over reported entries only
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_rd <= '0;
    end else if (host_move && in_reach(host_rd, host_target, ring_wr, size)) begin
      host_rd <= host_target;
    end
  end

  // Subordinate: counts of AWs, W bursts and Bs, each accepted AW kept at its count. A B comes
  // only for a burst whose AW and W are both in. The bus is quiet at a rewind, so the counts
  // restart at 0 with the DMA's issued queue.
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  count_t aw_count;
  count_t w_count;
  count_t b_count;
  logic [3:0] beat;
  logic [MAX_BURSTS-1:0][35:0] sub_addr;
  logic [MAX_BURSTS-1:0][7:0] sub_len;

  assign aw_fire = axi.awvalid && axi.awready;
  assign w_fire = axi.wvalid && axi.wready;
  assign b_fire = axi.bvalid && axi.bready;
  assign axi.awready = awready;
  assign axi.wready = wready;
  assign axi.bvalid = rst_n && bvalid_free && aw_count != b_count && w_count != b_count;
  assign axi.bresp = bresp;
  assign axi.bid = '0;

  always_ff @(posedge clk) begin
    if (!rst_n || jump) begin
      aw_count <= '0;
      w_count <= '0;
      b_count <= '0;
      beat <= '0;
    end else begin
      if (aw_fire) aw_count <= aw_count + 1'b1;
      if (w_fire && axi.wlast) w_count <= w_count + 1'b1;
      if (b_fire) b_count <= b_count + 1'b1;
      if (w_fire) beat <= axi.wlast ? '0 : beat + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_fire) begin
      sub_addr[aw_count[SLOT_W-1:0]] <= axi.awaddr[39:4];
      sub_len[aw_count[SLOT_W-1:0]]  <= axi.awlen;
    end
  end

  // The W beat's burst: an accepted AW, or the one on offer
  count_t w_ahead;
  logic w_accepted;
  logic w_known;
  logic [35:0] beat_addr;
  logic [7:0] burst_len;

  always_comb begin
    w_ahead = aw_count - w_count;
    w_accepted = w_ahead != '0 && w_ahead <= count_t'(MAX_BURSTS);
    w_known = w_accepted || (axi.awvalid && w_ahead == '0);
    beat_addr = (w_accepted ? sub_addr[w_count[SLOT_W-1:0]] : axi.awaddr[39:4]) + 36'(beat);
    burst_len = w_accepted ? sub_len[w_count[SLOT_W-1:0]] : axi.awlen;
  end

  // Ring entries the W beat writes, as words ahead of RING_WR
  logic  [1:0] half_written;
  dist_t [1:0] half_ahead;

  always_comb begin
    for (int half = 0; half < 2; half++) begin
      logic [40:0] offset;
      offset = {1'b0, beat_addr, 4'b0000} + 41'(8 * half) - {1'b0, RING_BASE};
      half_written[half] = w_fire && axi.wstrb[8*half] && !offset[40] && offset[39:3] < 37'(size);
      half_ahead[half] = ahead(ring_wr, pos_t'(offset[39:3]), size);
    end
  end

  // The property: every ring entry that a W beat writes lies in [RING_WR, RING_RD - 1), every
  // W beat has its AW and ends its burst where AWLEN says, and no burst leaves its block
  dist_t room;
  logic  ring_safe;

  assign room = dist_t'(size) - 1'b1 - ahead(host_rd, ring_wr, size);

  always_comb begin
    ring_safe = !axi.wvalid || (w_known && axi.wlast == (8'(beat) == burst_len));
    for (int half = 0; half < 2; half++) begin
      if (half_written[half] && half_ahead[half] >= room) ring_safe = 1'b0;
    end
    if (axi.awvalid && 32'(axi.awaddr[BLOCK_BYTE_W-1:4]) + 32'(axi.awlen) >= BLOCK_BEATS) begin
      ring_safe = 1'b0;
    end
  end

  // Admission: positions, the room estimates and the open burst
  pos_t  admit_pos;
  dist_t d_complete;
  dist_t d_issue;
  dist_t d_admit;
  dist_t free_room;
  logic  admission_ok;

  assign admit_pos = {u_admit.pos_block, u_admit.pos_word};

  always_comb begin
    room_t estimate;
    room_t limit;
    dist_t open_start;

    estimate = '0;
    open_start = '0;

    d_complete = ahead(ring_wr, complete, size);
    d_issue = ahead(ring_wr, u_axi.issue_pos, size);
    d_admit = ahead(ring_wr, admit_pos, size);
    free_room = room - d_admit;
    limit = room_t'(free_room);

    admission_ok = size_blocks != '0 && host_rd < size && ring_wr < size && complete < size
        && u_axi.issue_pos < size && u_admit.pos_block < size_blocks
        && u_admit.last_block == (u_admit.pos_block == size_blocks - 1'b1)
        && d_admit <= room;

    // Each stage of the room pipeline, less the words taken since, is at most the room now.
    // A rewind restarts the pipeline, and settle counts the stages still stale.
    if (!jump && u_admit.settle == 2'd0 && room_t'(u_admit.ring_free) > limit) begin
      admission_ok = 1'b0;
    end
    if (!jump && u_admit.settle <= 2'd1) begin
      estimate = room_t'(u_admit.diff_b) - room_t'(u_admit.taken_b);
      if (u_admit.bad_b || u_admit.diff_b < 0 || room_t'(u_admit.diff_b) >= room_t'(size)
          || estimate > limit) begin
        admission_ok = 1'b0;
      end
    end
    if (!jump && u_admit.settle <= 2'd2) begin
      estimate = room_t'(u_admit.diff_a);
      if (u_admit.bad_a || estimate < -room_t'(size) || estimate >= room_t'(size)) begin
        admission_ok = 1'b0;
      end
      if (estimate < 0) estimate = estimate + room_t'(size);
      if (estimate - room_t'(u_admit.taken_a) > limit) admission_ok = 1'b0;
    end

    // The open burst ends at the admission position, inside its block
    if (u_admit.slot_open != (u_admit.open_burst.valid && u_admit.pos_word[0])) begin
      admission_ok = 1'b0;
    end
    if (u_admit.open_burst.valid) begin
      open_start = dist_t'(u_admit.pos_word) - dist_t'(u_admit.open_burst.words);
      if (u_admit.open_burst.words == '0
          || BURST_WORDS_W'(u_admit.pos_word) < u_admit.open_burst.words
          || open_start[0] != u_admit.open_burst.low_skip
          || BURST_WORDS_W'(u_admit.open_burst.beats)
             != (BURST_WORDS_W'(u_admit.open_burst.low_skip) + u_admit.open_burst.words + 1'b1)
             >> 1) begin
        admission_ok = 1'b0;
      end
    end
  end

  // Bursts, in ring order from the completed position to the admission position: answered,
  // awaiting B, prefetched, queued, passed to the queue and open
  dist_t event_words;
  dist_t issued_words;
  dist_t prefetch_words;
  dist_t queued_words;
  dist_t packed_words;
  dist_t open_words;
  logic [MAX_BURSTS-1:0][35:0] slot_addr;
  logic [MAX_BURSTS-1:0][7:0] slot_len;
  logic [MAX_BURSTS-1:0][BURST_BEATS_W-1:0] slot_beats;
  logic [COUNT_W-1:0] data_slots;
  count_t loaded;
  count_t started;
  logic bursts_ok;

  always_comb begin
    pos_t position;
    int unsigned entry;
    logic fits;
    logic [DESC_PTR_W-1:0] desc_end;
    dist_t d_record;
    logic [7:0] credits;

    loaded = aw_count + count_t'(u_axi.aw_valid);
    started = loaded - count_t'(u_axi.w_waiting);
    bursts_ok = 1'b1;

    event_words = b_event && !b_entry.writeback ? dist_t'(b_entry.burst.words) : '0;
    if (b_event && !b_entry.writeback && !well_formed(b_entry.burst)) bursts_ok = 1'b0;

    prefetch_words = u_axi.prefetch_valid ? dist_t'(u_axi.prefetch_burst.words) : '0;
    position = ring_add(ring_wr, d_issue - prefetch_words, size);
    fits = well_formed(u_axi.prefetch_burst) && placed(u_axi.prefetch_burst, position);
    if (u_axi.prefetch_valid && (!fits || u_axi.prefetch_beat != position[POS_W-1:1])) begin
      bursts_ok = 1'b0;
    end

    // Issued bursts: each ends where the next newer one starts
    issued_words = '0;
    data_slots   = '0;
    for (int slot = 0; slot < MAX_BURSTS; slot++) begin
      issued_t held_entry;
      logic [SLOT_W-1:0] back;
      dist_t newer_words;
      held_entry = u_axi.issued_mem[slot];
      back = SLOT_W'(loaded - 1'b1 - count_t'(slot));
      slot_beats[slot] = held_entry.writeback ? BURST_BEATS_W'(1) : held_entry.burst.beats;
      slot_len[slot] = 8'(slot_beats[slot] - 1'b1);
      newer_words = '0;
      for (int other = 0; other < MAX_BURSTS; other++) begin
        if (SLOT_W'(loaded - 1'b1 - count_t'(other)) <= back
            && !u_axi.issued_mem[other].writeback) begin
          newer_words = newer_words + dist_t'(u_axi.issued_mem[other].burst.words);
        end
      end
      position = ring_add(ring_wr, d_issue - prefetch_words - newer_words, size);
      slot_addr[slot] = held_entry.writeback ? WB_BASE[39:4]
          : RING_BASE[39:4] + 36'(position[POS_W-1:1]);
      if (32'(back) < 32'(outstanding) && !held_entry.writeback) begin
        issued_words = issued_words + dist_t'(held_entry.burst.words);
        data_slots   = data_slots + 1'b1;
        if (!well_formed(held_entry.burst) || !placed(held_entry.burst, position)) begin
          bursts_ok = 1'b0;
        end
      end
    end

    // Queued bursts, oldest first
    queued_words = '0;
    for (int index = 0; index < CREDITS; index++) begin
      entry = int'(u_axi.desc_read) + index;
      if (entry >= CREDITS) entry = entry - CREDITS;
      if (index < int'(u_axi.desc_count)) begin
        position = ring_add(ring_wr, d_issue + queued_words, size);
        if (!well_formed(u_axi.desc_mem[entry]) || !placed(u_axi.desc_mem[entry], position)) begin
          bursts_ok = 1'b0;
        end
        queued_words = queued_words + dist_t'(u_axi.desc_mem[entry].words);
      end
    end

    packed_words = pack_desc_valid ? dist_t'(pack_desc.words) : '0;
    position = ring_add(ring_wr, d_issue + queued_words, size);
    if (pack_desc_valid && (!well_formed(pack_desc) || !placed(pack_desc, position))) begin
      bursts_ok = 1'b0;
    end
    open_words = u_admit.open_burst.valid ? dist_t'(u_admit.open_burst.words) : '0;

    // The chain of positions. After a failing B the completed position stops, and the bursts
    // after it keep their places.
    if (d_issue + queued_words + packed_words + open_words != d_admit
        || d_complete + event_words + issued_words + prefetch_words > d_issue
        || (state == STATE_RUN
            && d_complete + event_words + issued_words + prefetch_words != d_issue)) begin
      bursts_ok = 1'b0;
    end

    // Queue pointers, and each burst credit free or held by exactly one burst
    credits = 8'(u_admit.credits_free) + 8'(u_axi.desc_count) + 8'(u_axi.prefetch_valid)
        + 8'(data_slots) + 8'(b_event && !b_entry.writeback) + 8'(credit_release)
        + 8'(u_admit.open_burst.valid) + 8'(pack_desc_valid);
    desc_end = desc_add(u_axi.desc_read, u_axi.desc_count);
    if (u_axi.desc_count > CREDITS || u_axi.desc_read >= CREDITS || u_axi.desc_write != desc_end
        || credits != 8'(CREDITS)) begin
      bursts_ok = 1'b0;
    end
    if (outstanding > MAX_BURSTS || count_t'(outstanding) != loaded - b_count
        || u_axi.issued_write != SLOT_W'(loaded) || u_axi.issued_b != SLOT_W'(b_count)
        || u_axi.issued_w != SLOT_W'(started) || u_axi.w_waiting > outstanding
        || count_t'(w_count - b_count) > count_t'(started - b_count)
        || (u_axi.aw_valid && outstanding == '0)) begin
      bursts_ok = 1'b0;
    end

    // From the gather on the bus is quiet, and after the rewind everything stands at the
    // resumed position
    if (jump && state != STATE_HALT) bursts_ok = 1'b0;
    if (state >= STATE_GATHER && (!bus_quiet || credit_release)) bursts_ok = 1'b0;
    if (state == STATE_HALT && !jump
        && (u_axi.desc_count != '0 || u_axi.prefetch_valid || pack_desc_valid
            || u_admit.open_burst.valid || u_admit.slot_open || admit_pos != u_axi.issue_pos
            || admit_pos != complete)) begin
      bursts_ok = 1'b0;
    end

    // RING_WR, then the end of the last whole record, then the completed position
    d_record = ahead(ring_wr, u_report.complete, size);
    if (u_report.complete >= size || d_record + dist_t'(u_report.split_pending) != d_complete
        || (state == STATE_HALT && (u_report.split_pending || u_report.jump_pos != complete))) begin
      bursts_ok = 1'b0;
    end
  end

  // The bus: AWs against the issued bursts, and the W beats in flight, oldest first (the FIFO,
  // then the read stage). Each beat follows the one before it in its burst, or starts the next
  // burst after a last beat, and the W engine goes on from the newest.
  logic bus_ok;

  function automatic logic [15:0] data_strobe(input burst_t burst,
                                              input logic [BURST_BEATS_W-1:0] index);
    if (index == '0 && burst.low_skip) return 16'hFF00;
    if (index == burst.beats - 1'b1 && burst.high_skip) return 16'h00FF;
    return 16'hFFFF;
  endfunction

  always_comb begin
    logic [SLOT_W-1:0] slot;
    count_t burst;
    logic [BURST_BEATS_W-1:0] index;
    logic present;
    logic last;
    logic [15:0] strb;
    logic [15:0] want_strb;
    issued_t held_entry;

    bus_ok = 1'b1;
    want_strb = '0;
    slot = SLOT_W'(loaded - 1'b1);
    if (u_axi.aw_valid && (u_axi.aw_addr[39:4] != slot_addr[slot] || u_axi.aw_len != slot_len[slot]))
    begin
      bus_ok = 1'b0;
    end
    for (int back = 0; back < MAX_BURSTS; back++) begin
      slot = SLOT_W'(b_count + count_t'(back));
      if (back < int'(outstanding) - int'(u_axi.aw_valid)
          && (sub_addr[slot] != slot_addr[slot] || sub_len[slot] != slot_len[slot])) begin
        bus_ok = 1'b0;
      end
    end

    if (32'(u_axi.fifo_count) + 32'(u_axi.read_valid) > W_FIFO_DEPTH) bus_ok = 1'b0;
    burst = w_count;
    index = BURST_BEATS_W'(beat);
    for (int place = 0; place < PLACES; place++) begin
      present = place < int'(u_axi.fifo_count);
      last = u_axi.fifo[place%W_FIFO_DEPTH].last;
      strb = u_axi.fifo[place%W_FIFO_DEPTH].strb;
      if (place == int'(u_axi.fifo_count) && u_axi.read_valid) begin
        present = 1'b1;
        last = u_axi.read_last;
        strb = u_axi.read_strb;
      end
      if (present) begin
        slot = SLOT_W'(burst);
        held_entry = u_axi.issued_mem[slot];
        want_strb = data_strobe(held_entry.burst, index);
        if (count_t'(burst - b_count) >= count_t'(started - b_count)
            || index >= slot_beats[slot] || last != (index == slot_beats[slot] - 1'b1)
            || (held_entry.writeback ? strb != 16'hFF00 && strb != 16'h00FF : strb != want_strb))
        begin
          bus_ok = 1'b0;
        end
        if (last) begin
          burst = burst + 1'b1;
          index = '0;
        end else begin
          index = index + 1'b1;
        end
      end
    end

    slot = SLOT_W'(started - 1'b1);
    held_entry = u_axi.issued_mem[slot];
    if (u_axi.w_active) begin
      if (burst != started - 1'b1 || u_axi.w_left == '0 || u_axi.w_left > slot_beats[slot]
          || index != slot_beats[slot] - u_axi.w_left
          || u_axi.w_first != (u_axi.w_left == slot_beats[slot])
          || u_axi.w_writeback != held_entry.writeback
          || (!held_entry.writeback && (u_axi.w_low_skip != held_entry.burst.low_skip
                                        || u_axi.w_high_skip != held_entry.burst.high_skip))) begin
        bus_ok = 1'b0;
      end
    end else if (burst != started || index != '0) begin
      bus_ok = 1'b0;
    end
  end

  // Each task asserts its groups, and every group is assumed in the cycle before, so the
  // tasks together make one step of the induction
  logic [3:0] holds;
  logic [3:0] held = '1;

  always_comb begin
    holds[0] = !rst_n || ring_safe;
    holds[1] = (reset_count == 2'd0 || reset_count == 2'd3 || size_blocks != '0)
        && (!rst_n || admission_ok);
    holds[2] = !rst_n || bursts_ok;
    holds[3] = !rst_n || bus_ok;
  end

  always_ff @(posedge clk) begin
    held <= holds;
  end

  always_comb begin
    if (!COVER) begin
      assume (&held);
      if (PROVE[0]) a_property : assert (holds[0]);
      if (PROVE[1]) a_admission : assert (holds[1]);
      if (PROVE[2]) a_bursts : assert (holds[2]);
      if (PROVE[3]) a_bus : assert (holds[3]);
    end
  end

  // Reachable: a full ring, a write to the last free entry, and a rewind past RING_WR
  logic edge_written;

  always_comb begin
    edge_written = 1'b0;
    for (int half = 0; half < 2; half++) begin
      if (half_written[half] && half_ahead[half] == room - 1'b1) edge_written = 1'b1;
    end
  end

  always_comb begin
    if (COVER && rst_n) begin
      c_full : cover (state == STATE_RUN && free_room == '0 && d_admit != '0);
      c_edge : cover (edge_written && room == dist_t'(size) - 1'b1);
      c_rewind : cover (jump && resume_pos != ring_wr);
    end
  end

endmodule
