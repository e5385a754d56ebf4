// Host that drains the record ring and checks the record stream as it reads it
module abq_tb_host
  import abq_pkg::*;
(
    input logic clk,
    input logic irq
);
  // Behaviour set by the script
  bit enabled = 0;
  bit base_given = 0;
  bit size_given = 0;
  logic [AXI_ADDR_W-1:0] base = '0;
  longint unsigned size = 0;
  int consume_delay = 0;
  int poll_interval = 256;
  bit log_causes = 0;

  bit busy = 0;
  bit finished = 0;
  longint last_service = 0;
  longint words_read = 0;
  longint rounds = 0;
  longint ring_clear_cycle = -1;
  longint unsigned last_pointer = 0;
  int unsigned generation = 0;

  // Record stream state
  bit frame_known = 0;
  logic [FRAME_W-1:0] frame = '0;
  bit slot_known = 0;
  logic [SLOT_W-1:0] last_slot = '0;
  bit expect_second = 0;
  bit after_drop = 0;
  bit frame_from_start = 0;
  int run_gaps = 0;
  longint detections = 0;
  longint sifted_words = 0;
  longint frame_starts = 0;
  longint drop_markers = 0;
  longint records_lost = 0;

  task automatic configure(input string key, input longint value);
    case (key)
      "base": begin
        base = AXI_ADDR_W'(value);
        base_given = 1;
      end
      "size": begin
        size = longint'(value);
        size_given = 1;
      end
      "consume_delay": consume_delay = int'(value);
      "enable": enabled = value != 0;
      "poll_interval": poll_interval = int'(value);
      "log_causes": log_causes = value != 0;
      "take": take(value);
      default: abq_tb_pkg::fail($sformatf("unknown host key %s", key));
    endcase
  endtask

  function automatic logic [AXI_ADDR_W-1:0] ring_base();
    return base_given ? base : abq_tb_pkg::ring_base();
  endfunction

  function automatic longint unsigned ring_size();
    return size_given ? size : abq_tb_pkg::ring_size();
  endfunction

  // Stream state after a reset, or where records may be missing
  function automatic void restart_stream();
    frame_known = 0;
    slot_known = 0;
    expect_second = 0;
    after_drop = 0;
    frame_from_start = 0;
  endfunction

  // A RUN 1 -> 0 write lets one later frame number jump
  function automatic void note_run_gap();
    run_gaps++;
    frame_from_start = 0;
  endfunction

  function automatic bit may_jump();
    if (after_drop) return 1;
    if (run_gaps > 0) begin
      run_gaps--;
      return 1;
    end
    return 0;
  endfunction

  function automatic void check_record(input record_t word);
    logic [INPUT_W-1:0] code;
    logic [FRAME_W-1:0] number;
    logic [SLOT_W-1:0] slot;
    logic [FRAME_LOW_W-1:0] frame_low;
    code = word[REC_INPUT_LSB+:INPUT_W];

    if (expect_second) begin
      expect_second = 0;
      if (code != REC_CODE_FRAME || !word[REC_FLAGS_LSB+FRAME_FLAG_SECOND]) begin
        abq_tb_pkg::fail($sformatf("frame-start first word not followed by its second: %016h", word
                         ));
      end else begin
        if (word[58:56] > 3'd6) abq_tb_pkg::fail($sformatf("servo state %0d", word[58:56]));
        return;
      end
    end

    if (code == REC_CODE_FRAME) begin
      if (word[REC_FLAGS_LSB+FRAME_FLAG_SECOND]) begin
        abq_tb_pkg::fail($sformatf("frame-start second word without its first: %016h", word));
        return;
      end
      // Bit 57 names the active pilot
      if (word[55:48] != 0) begin
        abq_tb_pkg::fail($sformatf("reserved bits set in a frame start: %016h", word));
      end
      number = word[FRAME_W-1:0];
      if (frame_known && number != frame + 1) begin
        if (!(number > frame && may_jump())) begin
          abq_tb_pkg::fail($sformatf("frame number %0d follows %0d", number, frame));
        end
      end
      frame = number;
      frame_known = 1;
      frame_from_start = 1;
      slot_known = 0;
      after_drop = 0;
      expect_second = 1;
      frame_starts++;
    end else if (code == REC_CODE_DROP) begin
      if (word[59] || word[58:56] == 0 || word[55:32] != 0 || word[31:0] == 0) begin
        abq_tb_pkg::fail($sformatf("malformed drop marker: %016h", word));
      end
      drop_markers++;
      records_lost += longint'(word[31:0]);
      after_drop = 1;
      frame_from_start = 0;
    end else if (code == REC_CODE_SIFT) begin
      // The check bits are compared only while the frame comes from a frame start of
      // this run with nothing lost since, because a word before the first frame start
      // of a run or after a drop marker belongs to the frame that the next one closes.
      // The host can read a run's last frame start after the RUN = 0 write, so with a run
      // gap still owed a word of another frame starts the next run, which began mid-frame.
      if (frame_from_start && run_gaps > 0 &&
          word[SIFT_WORD_CHECK_LSB+:SIFT_CHECK_W] != frame[SIFT_CHECK_W-1:0]) begin
        frame_from_start = 0;
      end
      if (frame_from_start &&
          word[SIFT_WORD_CHECK_LSB+:SIFT_CHECK_W] != frame[SIFT_CHECK_W-1:0]) begin
        abq_tb_pkg::fail($sformatf(
                         "sifted word with check bits %0d inside frame %0d: %016h",
                         word[SIFT_WORD_CHECK_LSB+:SIFT_CHECK_W],
                         frame,
                         word
                         ));
      end
      sifted_words++;
    end else if (code < NUM_DATA_INPUTS) begin
      slot = word[REC_SLOT_LSB+:SLOT_W];
      frame_low = word[REC_FRAME_LSB+:FRAME_LOW_W];
      if (frame_known && frame_low != frame[FRAME_LOW_W-1:0]) begin
        if (!may_jump()) begin
          abq_tb_pkg::fail($sformatf(
                           "detection of frame %0d inside frame %0d: %016h",
                           frame_low,
                           frame[FRAME_LOW_W-1:0],
                           word
                           ));
        end
        frame_known = 0;
        slot_known  = 0;
      end
      if (!frame_known) begin
        frame = FRAME_W'(frame_low);
        frame_known = 1;
        slot_known = 0;
      end
      if (slot_known && slot < last_slot) begin
        abq_tb_pkg::fail($sformatf(
                         "slot %0d follows slot %0d in frame %0d", slot, last_slot, frame_low));
      end
      last_slot  = slot;
      slot_known = 1;
      detections++;
    end else begin
      abq_tb_pkg::fail($sformatf("record with code %0d: %016h", code, word));
    end
  endfunction

  // Read the ring from memory up to a given count of words written since reset, for a
  // ring that firmware leaves behind once the DMA is idle. RING_WR is not read, because
  // the block may already point it into the next ring.
  task automatic take(input longint total);
    logic [63:0] word;
    longint unsigned ring;
    longint unsigned last;
    while (busy) @(posedge clk);
    busy = 1;
    ring = ring_size();
    last = ring == 0 ? 0 : (longint'(total) * 8) % ring;
    while (abq_tb_pkg::host_rd != last) begin
      if (!u_axi.read_word(ring_base() + AXI_ADDR_W'(abq_tb_pkg::host_rd), word)) begin
        abq_tb_pkg::fail($sformatf("ring entry 0x%0h taken but never written", abq_tb_pkg::host_rd
                         ));
        abq_tb_pkg::seen($sformatf("event unwritten %0d %0h", abq_tb_pkg::cycle, abq_tb_pkg::host_rd
                         ));
      end else begin
        abq_tb_pkg::seen($sformatf("%016h", word));
        check_record(word);
      end
      u_axi.forget_word(ring_base() + AXI_ADDR_W'(abq_tb_pkg::host_rd));
      words_read++;
      abq_tb_pkg::host_rd = (abq_tb_pkg::host_rd + 8) % ring;
    end
    abq_tb_pkg::known_wr = last;
    busy = 0;
  endtask

  // One round: look at the causes, read RING_WR, take the words, hand the space back
  task automatic service(input bit final_round);
    logic [31:0] value;
    logic error;
    logic [63:0] word;
    logic [63:0] pointer;
    longint unsigned write_offset;
    longint unsigned offset;
    longint unsigned ring;
    int unsigned start_generation;

    while (busy) @(posedge clk);
    busy = 1;
    rounds++;
    start_generation = abq_tb_pkg::reset_generation;
    if (generation != start_generation) begin
      generation = start_generation;
      restart_stream();
      ring_clear_cycle = -1;
      last_pointer = 0;
    end
    ring = ring_size();

    begin : round
      u_apb.read(REG_IRQ_CAUSE, value, error);
      if (error !== 1'b0) abq_tb_pkg::fail("PSLVERR reading IRQ_CAUSE");
      if (log_causes)
        abq_tb_pkg::seen($sformatf("event cause %0d %08h", abq_tb_pkg::cycle - 2, value));
      if (abq_tb_pkg::reset_generation != start_generation) disable round;
      if (value[IRQ_RING]) begin
        if (abq_tb_pkg::wb_enabled() && (abq_tb_pkg::wb_done_count == 0 ||
                                         abq_tb_pkg::wb_done_cycle < ring_clear_cycle - 8)) begin
          abq_tb_pkg::fail("RING cause set before the pointer writeback completed");
        end
        u_apb.write(REG_IRQ_CAUSE, 32'(1) << IRQ_RING, error);
        if (error !== 1'b0) abq_tb_pkg::fail("PSLVERR clearing the RING cause");
        ring_clear_cycle = abq_tb_pkg::cycle;
      end
      if (ring == 0) disable round;

      u_apb.read(REG_RING_WR, value, error);
      if (error !== 1'b0) abq_tb_pkg::fail("PSLVERR reading RING_WR");
      if (abq_tb_pkg::reset_generation != start_generation) disable round;
      write_offset = longint'(value & 32'hFFFF_FFF8);
      if (value[2:0] != 0) abq_tb_pkg::fail($sformatf("RING_WR 0x%08h has low bits set", value));
      if (write_offset >= ring) begin
        abq_tb_pkg::fail($sformatf("RING_WR 0x%0h outside a ring of 0x%0h bytes", write_offset, ring
                         ));
        disable round;
      end
      if (abq_tb_pkg::ring_distance(
              abq_tb_pkg::host_rd, write_offset, ring
          ) < abq_tb_pkg::ring_distance(
              abq_tb_pkg::host_rd, abq_tb_pkg::known_wr, ring
          )) begin
        abq_tb_pkg::fail(
            $sformatf("RING_WR moved back from 0x%0h to 0x%0h", abq_tb_pkg::known_wr, write_offset
            ));
      end
      // The writeback may lag RING_WR but never passes it, and never goes back
      if (abq_tb_pkg::wb_enabled() && abq_tb_pkg::wb_done_count > 0) begin
        if (!u_axi.read_word(abq_tb_pkg::wb_address(), pointer)) begin
          abq_tb_pkg::fail("no pointer writeback in memory");
        end else if (pointer[63:32] != 0 || pointer >= ring || abq_tb_pkg::ring_distance(
                last_pointer, pointer, ring
            ) > abq_tb_pkg::ring_distance(
                last_pointer, write_offset, ring
            )) begin
          abq_tb_pkg::fail($sformatf(
                           "writeback 0x%0h is not between 0x%0h and RING_WR 0x%0h",
                           pointer,
                           last_pointer,
                           write_offset
                           ));
        end else begin
          last_pointer = pointer;
        end
      end
      abq_tb_pkg::known_wr = write_offset;

      offset = abq_tb_pkg::host_rd;
      while (offset != write_offset) begin
        if (!u_axi.read_word(ring_base() + AXI_ADDR_W'(offset), word)) begin
          abq_tb_pkg::fail($sformatf("ring entry 0x%0h reported but never written", offset));
          abq_tb_pkg::seen($sformatf("event unwritten %0d %0h", abq_tb_pkg::cycle, offset));
        end else begin
          abq_tb_pkg::seen($sformatf("%016h", word));
          check_record(word);
        end
        u_axi.forget_word(ring_base() + AXI_ADDR_W'(offset));
        words_read++;
        offset = (offset + 8) % ring;
      end

      if (offset != abq_tb_pkg::host_rd) begin
        if (consume_delay > 0 && !final_round) repeat (consume_delay) @(posedge clk);
        if (abq_tb_pkg::reset_generation != start_generation) disable round;
        u_apb.write(REG_RING_RD, 32'(offset), error);
        if (error !== 1'b0) abq_tb_pkg::fail("PSLVERR writing RING_RD");
        if (abq_tb_pkg::reset_generation != start_generation) disable round;
        abq_tb_pkg::host_rd = offset;
      end
    end

    last_service = abq_tb_pkg::cycle;
    busy = 0;
  endtask

  // Serve on the interrupt, or poll
  initial begin
    forever begin
      @(posedge clk);
      if (enabled && !finished &&
          ((irq === 1'b1 && abq_tb_pkg::cycle - last_service >= 32) ||
           abq_tb_pkg::cycle - last_service >= poll_interval)) begin
        service(0);
      end
    end
  end

endmodule
