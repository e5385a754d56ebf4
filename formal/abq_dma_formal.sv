// Ring proof of the record DMA: with free records, a free AXI subordinate and a host that frees
// only reported entries, no W beat writes a ring entry outside [RING_WR, RING_RD - 1). The
// lemmas below tie the DMA's pointers, queues and pipelines to each other and to the
// subordinate's view of AW and W (burst addresses and lengths, beats sent, strobes), so that an
// unbounded engine has an invariant to start from.
module abq_dma_formal #(
    parameter int unsigned MAX_BURSTS = 2,
    parameter int unsigned BUFFER_BEATS = 4,
    parameter int unsigned BLOCK_BYTES = 32
) (
    input logic clk,

    // Records
    input logic [1:0] rec_valid,
    input logic rec_frame_start,

    // Firmware
    input logic run,
    input logic [15:0] irq_count,
    input logic [23:0] irq_timeout,
    input logic error_clear,
    input logic [1:0] size_choice,
    input logic wb_enable,
    input logic wb_upper,

    // Host
    input logic host_move,
    input logic [3:0] host_target,

    // AXI subordinate
    input logic awready,
    input logic wready,
    input logic bvalid_free,
    input logic [1:0] bresp
);

  localparam int unsigned BLOCK_WORDS = BLOCK_BYTES / 8;
  localparam int unsigned BLOCK_WORD_W = $clog2(BLOCK_WORDS);
  localparam int unsigned BLOCK_BYTE_W = $clog2(BLOCK_BYTES);
  localparam int unsigned BLOCK_BEATS = BLOCK_BYTES / 16;
  localparam int unsigned OFFSET_W = BLOCK_BYTE_W + 2;
  localparam int unsigned POS_W = OFFSET_W - 3;
  localparam logic [39:0] RING_BASE = 40'h12_3456_7800;
  localparam logic [39:0] WB_BASE = 40'h12_3456_9000;

  // Reset in the first two cycles only
  logic [1:0] reset_count = '0;
  logic rst_n;

  assign rst_n = reset_count == 2'd2;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_count <= reset_count + 1'b1;
  end

  // Ring of one to three blocks, fixed for the run
  logic [1:0] size_blocks = 2'd1;
  logic [POS_W-1:0] size_words;

  always_ff @(posedge clk) begin
    if (!rst_n) size_blocks <= size_choice == 2'd0 ? 2'd1 : size_choice;
  end

  assign size_words = {size_blocks, BLOCK_WORD_W'(0)};

  abq_record_if rec ();
  abq_dma_ctl_if ctl ();
  abq_axi_wr_if axi ();

  abq_dma #(
      .BUFFER_BEATS(BUFFER_BEATS),
      .MAX_BURSTS(MAX_BURSTS),
      .OFFSET_W(OFFSET_W),
      .BLOCK_BYTES(BLOCK_BYTES)
  ) u_dma (
      .clk  (clk),
      .rst_n(rst_n),
      .rec  (rec),
      .ctl  (ctl),
      .axi  (axi)
  );

  assign rec.valid = rec_valid;
  // No record data: the property never reads it
  assign rec.word = '0;
  assign rec.frame_start = rec_frame_start;
  assign rec.mapped_slot = '0;

  // Host: RING_RD moves only forward over reported entries
  logic [POS_W-1:0] host_rd = '0;
  logic [POS_W-1:0] write_pos;
  logic host_step;
  logic [POS_W:0] target_ahead;
  logic [POS_W:0] write_ahead;

  assign write_pos = ctl.ring_wr[OFFSET_W-1:3];

  function automatic logic [POS_W:0] ring_ahead(
      input logic [POS_W-1:0] from, input logic [POS_W-1:0] to, input logic [POS_W-1:0] size);
    logic [POS_W:0] diff;
    diff = {1'b0, to} - {1'b0, from};
    return diff[POS_W] ? diff + {1'b0, size} : diff;
  endfunction

  always_comb begin
    target_ahead = ring_ahead(host_rd, host_target, size_words);
    write_ahead = ring_ahead(host_rd, write_pos, size_words);
    host_step = rst_n && host_move && host_target < size_words && target_ahead <= write_ahead;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) host_rd <= '0;
    else if (host_step) host_rd <= host_target;
  end

  assign ctl.run = run;
  assign ctl.ring_base = RING_BASE;
  assign ctl.ring_size = 32'({size_blocks, BLOCK_BYTE_W'(0)});
  assign ctl.ring_rd = 32'({host_rd, 3'b000});
  assign ctl.wb_enable = wb_enable;
  assign ctl.wb_addr = {WB_BASE[39:4], wb_upper, 3'b000};
  assign ctl.irq_count = irq_count;
  assign ctl.irq_timeout = irq_timeout;
  assign ctl.error_clear = error_clear;

  // Subordinate: a B only for a burst whose AW and W beats are all in
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic [2:0] aw_waiting;
  logic [2:0] w_waiting;

  assign aw_fire = axi.awvalid && axi.awready;
  assign w_fire = axi.wvalid && axi.wready;
  assign b_fire = axi.bvalid && axi.bready;
  assign axi.awready = awready;
  assign axi.wready = wready;
  assign axi.bvalid = rst_n && bvalid_free && aw_waiting != '0 && w_waiting != '0;
  assign axi.bresp = bresp;
  assign axi.bid = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_waiting <= '0;
      w_waiting  <= '0;
    end else begin
      aw_waiting <= aw_waiting + 3'(aw_fire) - 3'(b_fire);
      w_waiting  <= w_waiting + 3'(w_fire && axi.wlast) - 3'(b_fire);
    end
  end

  // Address of each W beat: the oldest accepted AW still sending, or the AW on offer
  logic [1:0][39:0] queued_addr;
  logic [1:0][7:0] queued_len;
  logic [1:0] queued_count;
  logic presented_done;
  logic [3:0] beat;
  logic w_known;
  logic aw_queued;
  logic [39:0] burst_addr;
  logic [39:0] beat_addr;

  always_comb begin
    w_known = queued_count != '0 || (axi.awvalid && !presented_done);
    burst_addr = queued_count != '0 ? queued_addr[0] : axi.awaddr;
    beat_addr = {burst_addr[39:4] + 36'(beat), 4'b0000};
    aw_queued = aw_fire && !(queued_count == '0 && (presented_done || (w_fire && axi.wlast)));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued_count <= '0;
      presented_done <= 1'b0;
      beat <= '0;
    end else begin
      if (w_fire) beat <= axi.wlast ? '0 : beat + 1'b1;
      if (aw_fire) presented_done <= 1'b0;
      else if (w_fire && axi.wlast && queued_count == '0) presented_done <= 1'b1;
      case ({
        aw_queued, w_fire && axi.wlast && queued_count != '0
      })
        2'b10: begin
          queued_addr[queued_count[0]] <= axi.awaddr;
          queued_len[queued_count[0]] <= axi.awlen;
          queued_count <= queued_count + 1'b1;
        end
        2'b01: begin
          queued_addr[0] <= queued_addr[1];
          queued_len[0] <= queued_len[1];
          queued_count <= queued_count - 1'b1;
        end
        2'b11: begin
          queued_addr[0] <= queued_count == 2'd1 ? axi.awaddr : queued_addr[1];
          queued_len[0] <= queued_count == 2'd1 ? axi.awlen : queued_len[1];
          queued_addr[1] <= axi.awaddr;
          queued_len[1] <= axi.awlen;
        end
        default: ;
      endcase
    end
  end

  // Each written word must lie in the free region
  logic [1:0] half_written;
  logic [1:0] half_in_ring;
  logic [1:0] half_free;
  logic [POS_W:0] free_ahead;

  assign free_ahead = ring_ahead(
      write_pos, host_rd == '0 ? size_words - 1'b1 : host_rd - 1'b1, size_words
  );

  always_comb begin
    half_written = {|axi.wstrb[15:8], |axi.wstrb[7:0]};
    for (int half = 0; half < 2; half++) begin
      logic [40:0] offset;
      logic [POS_W-1:0] entry;
      offset = {1'b0, beat_addr} + 41'(8 * half) - {1'b0, RING_BASE};
      half_in_ring[half] = !offset[40] && offset[39:3] < 37'(size_words);
      entry = offset[OFFSET_W-1:3];
      half_free[half] = ring_ahead(write_pos, entry, size_words) < free_ahead;
    end
  end


  // Lemmas over the DMA's own state, proved with the property. Words from RING_WR onwards:
  // completed, awaiting B, prefetched (ending at the issue position), queued, being formed
  // (ending at the admission position), and the admission position short of RING_RD - 1.
  localparam int unsigned CREDITS = BUFFER_BEATS / BLOCK_BEATS + MAX_BURSTS;
  localparam int unsigned ISSUED_PTR_W = MAX_BURSTS > 1 ? $clog2(MAX_BURSTS) : 1;
  localparam int unsigned SUM_W = 8;

  typedef logic [SUM_W-1:0] sum_t;

  function automatic logic [POS_W-1:0] ring_add(input sum_t position, input sum_t words,
                                                input logic [POS_W-1:0] size);
    sum_t total;
    total = position + words;
    if (total >= sum_t'(size)) total = total - sum_t'(size);
    if (total >= sum_t'(size)) total = total - sum_t'(size);
    return POS_W'(total);
  endfunction

  function automatic logic [POS_W-1:0] ring_sub(input logic [POS_W-1:0] position, input sum_t words,
                                                input logic [POS_W-1:0] size);
    sum_t total;
    total = sum_t'(position) + sum_t'(size) + sum_t'(size) - words;
    if (total >= sum_t'(size)) total = total - sum_t'(size);
    if (total >= sum_t'(size)) total = total - sum_t'(size);
    return POS_W'(total);
  endfunction

  function automatic logic well_formed(input abq_dma_pkg::burst_t burst);
    return burst.words != '0 && burst.words <= 6'(BLOCK_WORDS)
        && 6'(burst.beats) == (6'(burst.low_skip) + burst.words + 6'd1) >> 1
        && burst.high_skip == ((6'(burst.low_skip) + burst.words) % 6'd2 == 6'd1);
  endfunction

  // A burst starts on the half its first beat skips to, and stays inside its block
  function automatic logic placed(input abq_dma_pkg::burst_t burst, input logic [POS_W-1:0] start);
    return start[0] == burst.low_skip
        && 6'(start[BLOCK_WORD_W-1:0]) + burst.words <= 6'(BLOCK_WORDS);
  endfunction

  logic configured;
  logic [POS_W-1:0] wr;
  logic [POS_W-1:0] complete;
  logic [POS_W-1:0] complete_raw;
  logic [POS_W-1:0] issue_pos;
  logic [POS_W-1:0] admit_pos;
  logic [POS_W-1:0] read_last;
  logic [1:0] report_state;
  sum_t ahead_complete;
  sum_t ahead_raw;
  sum_t ahead_issue;
  sum_t ahead_admit;
  sum_t ahead_reported;
  sum_t free_words;
  sum_t issued_words;
  sum_t prefetch_words;
  sum_t event_words;
  sum_t queued_words;
  sum_t packed_words;
  sum_t open_words;
  logic chain_ok;
  logic pipeline_ok;
  logic w_engine_ok;
  logic issue_safe;
  logic unconfigured_ok;
  logic [2:0] issued_data_count;
  logic [2:0] lasts_waiting;
  logic [16:0] lemma_fail;
  sum_t aw_words;
  int queue_index;
  logic [39:0] want_addr;
  logic [7:0] want_len;
  int first_place;
  int segment;
  int segment_beats;
  int place_beats[MAX_BURSTS+abq_dma_pkg::W_FIFO_DEPTH+2];
  logic [MAX_BURSTS+abq_dma_pkg::W_FIFO_DEPTH+1:0] place_low_skip;
  logic [MAX_BURSTS+abq_dma_pkg::W_FIFO_DEPTH+1:0] place_high_skip;
  logic [MAX_BURSTS+abq_dma_pkg::W_FIFO_DEPTH+1:0] place_writeback;
  logic [15:0] want_strb;
  int w_finished;
  int wb_count;
  logic newest_last;

  assign configured = u_dma.size_blocks == size_blocks && size_blocks != '0;
  assign wr = write_pos;
  assign complete = u_dma.u_report.complete;
  assign complete_raw = u_dma.u_report.complete_raw;
  assign issue_pos = u_dma.u_axi.issue_pos;
  assign admit_pos = {u_dma.u_admit.pos_block, u_dma.u_admit.pos_word};
  assign read_last = host_rd == '0 ? size_words - 1'b1 : host_rd - 1'b1;
  assign report_state = u_dma.u_report.state;

  always_comb begin
    logic [ISSUED_PTR_W-1:0] entry;
    logic [ISSUED_PTR_W-1:0] current;
    logic [POS_W-1:0] start;
    logic [POS_W-1:0] current_start;
    int unsigned desc_entry;
    abq_dma_pkg::burst_t current_burst;
    logic current_found;
    logic [POS_W-1:0] word;
    logic [4:0] beat_index;
    logic [POS_W+1:0] wrapped_a;

    ahead_complete = sum_t'(ring_ahead(wr, complete, size_words));
    ahead_raw = sum_t'(ring_ahead(wr, complete_raw, size_words));
    ahead_issue = sum_t'(ring_ahead(wr, issue_pos, size_words));
    ahead_admit = sum_t'(ring_ahead(wr, admit_pos, size_words));
    ahead_reported = sum_t'(ring_ahead(host_rd, wr, size_words));
    free_words = sum_t'(ring_ahead(admit_pos, read_last, size_words));

    lemma_fail = '0;
    current_found = 1'b0;
    current_start = '0;
    current_burst = '0;
    current = u_dma.u_axi.issued_w - 1'b1;
    if (MAX_BURSTS == 1) current = '0;

    // Bursts awaiting B, placed backwards from the prefetched burst
    prefetch_words = u_dma.u_axi.prefetch_valid ? sum_t'(u_dma.u_axi.prefetch_burst.words) : '0;
    if (u_dma.u_axi.prefetch_valid) begin
      start = ring_sub(issue_pos, prefetch_words, size_words);
      if (!well_formed(
              u_dma.u_axi.prefetch_burst
          ) || !placed(
              u_dma.u_axi.prefetch_burst, start
          ) || u_dma.u_axi.prefetch_beat != start[POS_W-1:1]) begin
        lemma_fail[0] = 1'b1;
      end
    end
    issued_words = '0;
    issued_data_count = '0;
    for (int back = 0; back < MAX_BURSTS; back++) begin
      entry = u_dma.u_axi.issued_write - 1'b1 - ISSUED_PTR_W'(back);
      if (MAX_BURSTS == 1) entry = '0;
      if (back < int'(u_dma.u_axi.outstanding) && !u_dma.u_axi.issued_mem[entry].writeback) begin
        issued_words = issued_words + sum_t'(u_dma.u_axi.issued_mem[entry].burst.words);
        issued_data_count = issued_data_count + 1'b1;
        start = ring_sub(issue_pos, prefetch_words + issued_words, size_words);
        if (!well_formed(
                u_dma.u_axi.issued_mem[entry].burst
            ) || !placed(
                u_dma.u_axi.issued_mem[entry].burst, start
            )) begin
          lemma_fail[1] = 1'b1;
        end
        if (entry == current) begin
          current_found = 1'b1;
          current_start = start;
          current_burst = u_dma.u_axi.issued_mem[entry].burst;
        end
      end
    end
    event_words = u_dma.u_axi.b_event && !u_dma.u_axi.b_entry.writeback
        ? sum_t'(u_dma.u_axi.b_entry.burst.words) : '0;
    if (u_dma.u_axi.b_event && !u_dma.u_axi.b_entry.writeback && (!well_formed(
            u_dma.u_axi.b_entry.burst
        ) || (report_state == 2'd0 && !placed(
            u_dma.u_axi.b_entry.burst, complete_raw
        )))) begin
      lemma_fail[2] = 1'b1;
    end

    // Bursts queued, being pushed and being formed, placed forwards from the issue position
    queued_words = '0;
    for (int ahead = 0; ahead < CREDITS; ahead++) begin
      desc_entry = int'(u_dma.u_axi.desc_read) + ahead;
      if (desc_entry >= CREDITS) desc_entry = desc_entry - CREDITS;
      if (ahead < int'(u_dma.u_axi.desc_count)) begin
        start = ring_add(sum_t'(issue_pos), queued_words, size_words);
        if (!well_formed(
                u_dma.u_axi.desc_mem[desc_entry]
            ) || !placed(
                u_dma.u_axi.desc_mem[desc_entry], start
            )) begin
          lemma_fail[3] = 1'b1;
        end
        queued_words = queued_words + sum_t'(u_dma.u_axi.desc_mem[desc_entry].words);
      end
    end
    packed_words = u_dma.u_admit.pack_desc_valid ? sum_t'(u_dma.u_admit.pack_desc.words) : '0;
    if (u_dma.u_admit.pack_desc_valid) begin
      start = ring_add(sum_t'(issue_pos), queued_words, size_words);
      if (!well_formed(u_dma.u_admit.pack_desc) || !placed(u_dma.u_admit.pack_desc, start)) begin
        lemma_fail[4] = 1'b1;
      end
    end
    open_words = u_dma.u_admit.open_burst.valid ? sum_t'(u_dma.u_admit.open_burst.words) : '0;
    if (u_dma.u_admit.open_burst.valid) begin
      start = ring_sub(admit_pos, open_words, size_words);
      if (open_words == '0 || open_words > sum_t'(BLOCK_WORDS - 1)
          || start[0] != u_dma.u_admit.open_burst.low_skip
          || 6'(start[BLOCK_WORD_W-1:0]) + 6'(open_words) > 6'(BLOCK_WORDS - 1)
          || 6'(u_dma.u_admit.open_burst.beats)
             != (6'(u_dma.u_admit.open_burst.low_skip) + 6'(open_words) + 6'd1) >> 1) begin
        lemma_fail[5] = 1'b1;
      end
    end
    if (u_dma.u_admit.slot_open != (u_dma.u_admit.open_burst.valid && admit_pos[0])) begin
      lemma_fail[6] = 1'b1;
    end

    // Every position lies inside the ring
    if (host_rd >= size_words || admit_pos >= size_words || issue_pos >= size_words
        || wr >= size_words || complete >= size_words || complete_raw >= size_words
        || (!u_dma.restart
            && u_dma.u_admit.last_block != (u_dma.u_admit.pos_block == size_blocks - 1'b1))) begin
      lemma_fail[7] = 1'b1;
    end

    // The ring is taken once, from the state above
    if (u_dma.base_blocks != RING_BASE[39:BLOCK_BYTE_W]
        || (u_dma.restart && (host_rd != '0 || admit_pos != '0 || issue_pos != '0 || wr != '0
                              || complete != '0 || complete_raw != '0 || report_state != 2'd0
                              || u_dma.u_report.split_pending || u_dma.u_axi.desc_count != '0
                              || u_dma.u_axi.prefetch_valid || u_dma.u_axi.outstanding != '0
                              || u_dma.u_admit.open_burst.valid || u_dma.u_admit.pack_desc_valid
                              || u_dma.u_admit.slot_open || u_dma.u_report.wb_request
                              || u_dma.u_report.wb_busy || !u_dma.bus_quiet))) begin
      lemma_fail[8] = 1'b1;
    end

    // The error state: the bus is quiet from GATHER on, and from HALT on every pointer stands at
    // the failing record (admission and issue once the jump has been taken)
    if (report_state >= 2'd2 && (!u_dma.bus_quiet || u_dma.u_admit.pack_desc_valid)) begin
      lemma_fail[9] = 1'b1;
    end
    if (report_state == 2'd3 && (complete_raw != complete || u_dma.u_report.split_pending
                                 || u_dma.u_report.jump_pos != complete
                                 || (!u_dma.jump && (issue_pos != complete
                                     || admit_pos != complete || u_dma.u_axi.desc_count != '0
                                     || u_dma.u_axi.prefetch_valid
                                     || u_dma.u_admit.open_burst.valid
                                     || u_dma.u_admit.slot_open)))) begin
      lemma_fail[10] = 1'b1;
    end
    if (u_dma.jump && report_state != 2'd3 && !u_dma.restart) begin
      lemma_fail[11] = 1'b1;
    end

    // Queue pointers, and every burst credit either free or held by exactly one burst
    if (size_blocks == '0 || int'(u_dma.u_axi.desc_read) >= CREDITS
        || int'(u_dma.u_axi.desc_write) >= CREDITS
        || int'(u_dma.u_axi.desc_count) > CREDITS
        || (int'(u_dma.u_axi.desc_read) + int'(u_dma.u_axi.desc_count)) % CREDITS
           != int'(u_dma.u_axi.desc_write)
        || int'(u_dma.u_axi.outstanding) > MAX_BURSTS
        || (int'(u_dma.u_axi.issued_b) + int'(u_dma.u_axi.outstanding)) % MAX_BURSTS
           != int'(u_dma.u_axi.issued_write)
        || u_dma.u_axi.w_waiting > u_dma.u_axi.outstanding
        || (int'(u_dma.u_axi.issued_write) + MAX_BURSTS - int'(u_dma.u_axi.w_waiting)) % MAX_BURSTS
           != int'(u_dma.u_axi.issued_w)
        || int'(u_dma.u_admit.credits_free) + int'(u_dma.u_axi.desc_count)
           + int'(u_dma.u_axi.prefetch_valid) + int'(issued_data_count)
           + int'(u_dma.u_axi.b_event && !u_dma.u_axi.b_entry.writeback)
           + int'(u_dma.credit_release) + int'(u_dma.u_admit.open_burst.valid)
           + int'(u_dma.u_admit.pack_desc_valid) != CREDITS) begin
      lemma_fail[12] = 1'b1;
    end

    // At most one pointer writeback, requested, issued or answered, while the report side waits
    wb_count = int'(u_dma.u_report.wb_request) + int'(u_dma.u_axi.b_event && u_dma.u_axi.b_entry.writeback);
    for (int back = 0; back < MAX_BURSTS; back++) begin
      entry = u_dma.u_axi.issued_write - 1'b1 - ISSUED_PTR_W'(back);
      if (MAX_BURSTS == 1) entry = '0;
      if (back < int'(u_dma.u_axi.outstanding) && u_dma.u_axi.issued_mem[entry].writeback) begin
        wb_count = wb_count + 1;
      end
    end
    if (wb_count > 1 || (wb_count == 1 && !u_dma.u_report.wb_busy)
        || (report_state == 2'd0 && u_dma.u_report.wb_busy && wb_count == 0)
        || (report_state != 2'd0 && u_dma.u_report.wb_request)
        || (report_state == 2'd3 && u_dma.u_report.wb_busy)) begin
      lemma_fail[13] = 1'b1;
    end

    // The subordinate's counts against the DMA's: AWs accepted are the bursts issued less the
    // one on offer, and W bursts finished are those started less the one being read out and
    // those whose last beat still waits in the read stage or the W FIFO
    lasts_waiting = '0;
    if (u_dma.u_axi.read_valid && u_dma.u_axi.read_last) lasts_waiting = lasts_waiting + 1'b1;
    for (int slot = 0; slot < abq_dma_pkg::W_FIFO_DEPTH; slot++) begin
      if (slot < int'(u_dma.u_axi.fifo_count) && u_dma.u_axi.fifo[slot].last) begin
        lasts_waiting = lasts_waiting + 1'b1;
      end
    end
    newest_last = u_dma.u_axi.read_valid ? u_dma.u_axi.read_last : 1'b0;
    for (int slot = 0; slot < abq_dma_pkg::W_FIFO_DEPTH; slot++) begin
      if (!u_dma.u_axi.read_valid && slot == int'(u_dma.u_axi.fifo_count) - 1) begin
        newest_last = u_dma.u_axi.fifo[slot].last;
      end
    end
    w_finished = int'(u_dma.u_axi.outstanding) - int'(u_dma.u_axi.w_waiting)
        - int'(u_dma.u_axi.w_active) - int'(lasts_waiting);
    if (int'(aw_waiting) != int'(u_dma.u_axi.outstanding) - int'(u_dma.u_axi.aw_valid)
        || w_finished < 0 || int'(w_waiting) != w_finished
        || int'(queued_count) != int'(aw_waiting) - int'(w_waiting) + int'(presented_done)
        || (presented_done && (!u_dma.u_axi.aw_valid || queued_count != '0))
        || (u_dma.u_axi.aw_valid && u_dma.u_axi.outstanding == '0)
        || ((u_dma.u_axi.fifo_count != '0 || u_dma.u_axi.read_valid) && !u_dma.u_axi.w_active
            && !newest_last)
        || int'(u_dma.u_axi.fifo_count) > abq_dma_pkg::W_FIFO_DEPTH
        || int'(u_dma.u_axi.fifo_count) + int'(u_dma.u_axi.read_valid)
           > abq_dma_pkg::W_FIFO_DEPTH) begin
      lemma_fail[14] = 1'b1;
    end

    // The subordinate's AW queue against the DMA's issued queue, oldest W burst first
    aw_words = '0;
    for (int back = 0; back < MAX_BURSTS; back++) begin
      entry = u_dma.u_axi.issued_write - 1'b1 - ISSUED_PTR_W'(back);
      if (MAX_BURSTS == 1) entry = '0;
      want_addr = {WB_BASE[39:4], 4'b0000};
      want_len = '0;
      if (!u_dma.u_axi.issued_mem[entry].writeback) begin
        aw_words = aw_words + sum_t'(u_dma.u_axi.issued_mem[entry].burst.words);
        start = ring_sub(issue_pos, prefetch_words + aw_words, size_words);
        want_addr = RING_BASE + {29'd0, start[POS_W-1:1], 4'b0000};
        want_len = 8'(u_dma.u_axi.issued_mem[entry].burst.beats) - 1'b1;
      end
      queue_index = int'(u_dma.u_axi.outstanding) - 1 - back - w_finished;
      if (back < int'(u_dma.u_axi.outstanding)) begin
        if (queue_index >= 0 && queue_index < int'(queued_count)
            && (queued_addr[queue_index][39:4] != want_addr[39:4]
                || queued_len[queue_index] != want_len)) begin
          lemma_fail[16] = 1'b1;
        end
        if (back == 0 && u_dma.u_axi.aw_valid
            && (axi.awaddr[39:4] != want_addr[39:4] || axi.awlen != want_len)) begin
          lemma_fail[16] = 1'b1;
        end
      end
    end

    // W beats against the bursts they belong to. The FIFO and the read stage hold the rest of
    // the oldest W burst after the subordinate's beat count, then whole bursts, each ending with
    // its last beat, then the start of the engine's burst, whose other beats are still to issue.
    for (int place = 0; place < MAX_BURSTS + abq_dma_pkg::W_FIFO_DEPTH + 2; place++) begin
      place_beats[place] = -1;
      place_low_skip[place] = 1'b0;
      place_high_skip[place] = 1'b0;
      place_writeback[place] = 1'b0;
    end
    for (int place = 0; place < MAX_BURSTS; place++) begin
      entry = u_dma.u_axi.issued_b + ISSUED_PTR_W'(place);
      if (MAX_BURSTS == 1) entry = '0;
      if (place < int'(u_dma.u_axi.outstanding)) begin
        place_beats[place] = u_dma.u_axi.issued_mem[entry].writeback ? 1
            : int'(u_dma.u_axi.issued_mem[entry].burst.beats);
        place_writeback[place] = u_dma.u_axi.issued_mem[entry].writeback;
        place_low_skip[place] = u_dma.u_axi.issued_mem[entry].burst.low_skip;
        place_high_skip[place] = u_dma.u_axi.issued_mem[entry].burst.high_skip;
      end
    end
    first_place = w_finished < 0 ? 0 : w_finished;
    segment = 0;
    segment_beats = int'(beat);
    for (int slot = 0; slot <= abq_dma_pkg::W_FIFO_DEPTH; slot++) begin
      logic present;
      logic last;
      logic [15:0] strb;
      present = slot < int'(u_dma.u_axi.fifo_count);
      last = slot < abq_dma_pkg::W_FIFO_DEPTH ? u_dma.u_axi.fifo[slot].last : 1'b0;
      strb = slot < abq_dma_pkg::W_FIFO_DEPTH ? u_dma.u_axi.fifo[slot].strb : '0;
      if (slot == int'(u_dma.u_axi.fifo_count) && u_dma.u_axi.read_valid) begin
        present = 1'b1;
        last = u_dma.u_axi.read_last;
        strb = u_dma.u_axi.read_strb;
      end
      if (present) begin
        // A data beat writes both halves but the skipped ones at the ends of its burst
        want_strb = 16'hFFFF;
        if (segment_beats == 0 && place_low_skip[first_place+segment]) want_strb = 16'hFF00;
        else if (segment_beats == place_beats[first_place+segment] - 1
                 && place_high_skip[first_place+segment]) want_strb = 16'h00FF;
        if (place_writeback[first_place+segment] ? strb != 16'hFF00 && strb != 16'h00FF
            : strb != want_strb) begin
          lemma_fail[15] = 1'b1;
        end
        segment_beats = segment_beats + 1;
        if (last) begin
          if (segment_beats != place_beats[first_place + segment]) lemma_fail[15] = 1'b1;
          segment = segment + 1;
          segment_beats = 0;
        end
      end
    end
    if (u_dma.u_axi.w_active) begin
      if (segment_beats + int'(u_dma.u_axi.w_left) != place_beats[first_place + segment]
          || first_place + segment != int'(u_dma.u_axi.outstanding) - int'(u_dma.u_axi.w_waiting) - 1
          || u_dma.u_axi.w_left == '0
          || u_dma.u_axi.w_writeback != place_writeback[first_place+segment]) begin
        lemma_fail[15] = 1'b1;
      end
    end else if (segment_beats != 0) begin
      lemma_fail[15] = 1'b1;
    end
    if (segment_beats != 0 && !w_known) lemma_fail[15] = 1'b1;

    // The chain of positions
    chain_ok = ahead_complete + sum_t'(u_dma.u_report.split_pending) == ahead_raw
        && ahead_issue + queued_words + packed_words + open_words == ahead_admit
        && ahead_admit + ahead_reported <= sum_t'(size_words) - 1'b1;
    if (report_state == 2'd0) begin
      chain_ok = chain_ok && ahead_raw + event_words + issued_words + prefetch_words == ahead_issue;
    end else begin
      chain_ok = chain_ok && ahead_raw + issued_words + prefetch_words <= ahead_issue;
    end

    // Ring room pipeline against the room RING_RD leaves now
    pipeline_ok = 1'b1;
    if (!u_dma.jump && u_dma.u_admit.settle == 2'd0 && !u_dma.u_admit.ring_free[POS_W+1]
        && sum_t'(u_dma.u_admit.ring_free) > free_words) begin
      pipeline_ok = 1'b0;
    end
    if (!u_dma.jump && u_dma.u_admit.settle <= 2'd1 && (u_dma.u_admit.bad_b
        || sum_t'(u_dma.u_admit.diff_b) > free_words + sum_t'(u_dma.u_admit.taken_b))) begin
      pipeline_ok = 1'b0;
    end
    wrapped_a = u_dma.u_admit.diff_a;
    if (wrapped_a[POS_W+1]) wrapped_a = wrapped_a + (POS_W + 2)'(size_words);
    if (!u_dma.jump && u_dma.u_admit.settle <= 2'd2 && (u_dma.u_admit.bad_a
        || sum_t'(wrapped_a) > free_words + sum_t'(u_dma.u_admit.taken_a))) begin
      pipeline_ok = 1'b0;
    end

    // Before a ring is taken every position is 0 and nothing is admitted
    unconfigured_ok = u_dma.size_blocks == '0 && u_dma.base_blocks == '0 && host_rd == '0
        && !u_dma.restart && admit_pos == '0 && issue_pos == '0 && wr == '0
        && complete == '0 && complete_raw == '0 && !u_dma.u_report.split_pending
        && u_dma.u_axi.desc_count == '0 && !u_dma.u_axi.prefetch_valid
        && u_dma.u_axi.outstanding == '0 && !u_dma.u_admit.open_burst.valid
        && !u_dma.u_admit.pack_desc_valid && !u_dma.u_admit.slot_open && report_state == 2'd0
        && (u_dma.u_admit.settle > 2'd2 || u_dma.u_admit.bad_a)
        && (u_dma.u_admit.settle > 2'd1 || u_dma.u_admit.bad_b)
        && (u_dma.u_admit.settle != 2'd0 || $signed(u_dma.u_admit.ring_free) <= 0) &&
        !u_dma.u_axi.aw_valid && !u_dma.u_report.wb_request && !u_dma.u_report.wb_busy &&
        u_dma.u_report.unreported == '0 && !u_dma.u_axi.w_active && u_dma.u_axi.w_waiting == '0 &&
        u_dma.u_axi.fifo_count == '0 && !u_dma.u_axi.read_valid && !u_dma.u_axi.b_event &&
        aw_waiting == '0 && w_waiting == '0 && queued_count == '0 && !presented_done &&
        !u_dma.credit_release && int'(u_dma.u_admit.credits_free) == CREDITS;

    // The W engine works on the newest started burst that still awaits its B
    w_engine_ok = 1'b1;
    if (u_dma.u_axi.w_active && !u_dma.u_axi.w_writeback) begin
      if (!current_found || u_dma.u_axi.w_left == '0
          || u_dma.u_axi.w_left > current_burst.beats
          || u_dma.u_axi.w_low_skip != current_burst.low_skip
          || u_dma.u_axi.w_high_skip != current_burst.high_skip
          || u_dma.u_axi.w_first != (u_dma.u_axi.w_left == current_burst.beats)) begin
        w_engine_ok = 1'b0;
      end
    end

    // Each word the W engine reads out lies behind the admission position
    issue_safe = 1'b1;
    beat_index = 5'(current_burst.beats) - 5'(u_dma.u_axi.w_left);
    for (int half = 0; half < 2; half++) begin
      word = ring_add(
        sum_t'(current_start) + sum_t'(2 * beat_index) + sum_t'(half),
        sum_t'(size_words) - sum_t'(current_burst.low_skip),
        size_words
      );
      if (u_dma.u_axi.issue && !u_dma.u_axi.w_writeback && u_dma.u_axi.issue_strb[8*half]
          && sum_t'(ring_ahead(
              wr, word, size_words
          )) >= ahead_admit) begin
        issue_safe = 1'b0;
      end
    end
  end

  // One property, so that the proof engine gives it all its time
  logic ring_safe;

  always_comb begin
    ring_safe = 1'b1;
    if (axi.wvalid && !w_known) ring_safe = 1'b0;
    for (int half = 0; half < 2; half++) begin
      if (w_fire && half_written[half] && half_in_ring[half] && !half_free[half]) ring_safe = 1'b0;
    end
    if (aw_waiting > 3'(MAX_BURSTS)) ring_safe = 1'b0;
    if (axi.awvalid && int'(axi.awaddr[BLOCK_BYTE_W-1:4]) + int'(axi.awlen) >= BLOCK_BEATS) begin
      ring_safe = 1'b0;
    end
  end

  // The lemmas join the property only where an unbounded engine needs them; a bounded run of the
  // property alone goes deeper.
  always_comb begin
    if (rst_n) begin
`ifdef RING_LEMMAS
      assert (ring_safe && lemma_fail[16:11] == '0 && (configured ? lemma_fail == '0 && chain_ok
              && pipeline_ok && w_engine_ok && issue_safe : unconfigured_ok));
`else
      assert (ring_safe);
`endif
    end
  end

endmodule
