// Record DMA: writes the record stream into the host ring over AXI4 and reports RING_WR.
// Admission assigns every word a ring entry and a buffer slot, the packer writes whole beats,
// full blocks (or flushed parts) leave as bursts, and completion moves RING_WR. Blocks are
// 256 bytes unless set smaller; burst fields are sized for 256.
//
// The buffer is two single-port banks, even beats and odd beats. The packer writes up to two
// consecutive beats a cycle and always wins its bank, so records never wait; the W engine reads
// from the other bank or waits one cycle. Both walk the slots in order, so after one such wait
// the two streams fall into opposite phases and both then run at a beat per cycle.
module abq_dma
  import abq_dma_pkg::*;
#(
    parameter int unsigned BUFFER_BEATS = abq_pkg::DMA_BUFFER_BEATS,
    parameter int unsigned MAX_BURSTS = abq_pkg::MAX_BURSTS,
    parameter int unsigned OFFSET_W = 32,
    parameter int unsigned BLOCK_BYTES = RING_BLOCK_BYTES
) (
    input logic clk,
    input logic rst_n,
    abq_record_if.sink rec,
    abq_dma_ctl_if.dma ctl,
    abq_axi_wr_if.manager axi
);

  localparam int unsigned BLOCK_WORDS = BLOCK_BYTES / WORD_BYTES;
  localparam int unsigned BLOCK_WORD_W = $clog2(BLOCK_WORDS);
  localparam int unsigned BLOCK_BYTE_W = $clog2(BLOCK_BYTES);
  localparam int unsigned BLOCK_BEATS = BLOCK_BYTES / (abq_pkg::AXI_DATA_W / 8);
  localparam int unsigned POS_W = OFFSET_W - $clog2(WORD_BYTES);
  localparam int unsigned BLOCK_INDEX_W = POS_W - BLOCK_WORD_W;
  localparam int unsigned CREDITS = BUFFER_BEATS / BLOCK_BEATS + MAX_BURSTS;
  localparam int unsigned SLOT_INDEX_W = $clog2(BUFFER_BEATS);
  localparam int unsigned ROW_W = SLOT_INDEX_W - 1;
  localparam int unsigned BANK_DEPTH = BUFFER_BEATS / 2;
  localparam int unsigned OUTSTANDING_W = $clog2(MAX_BURSTS + 1);

  // Ring configuration, taken while stopped and idle
  logic [abq_pkg::AXI_ADDR_W-BLOCK_BYTE_W-1:0] base_blocks;
  logic [BLOCK_INDEX_W-1:0] size_blocks;
  logic [abq_pkg::AXI_ADDR_W-1:0] ring_base;
  logic [POS_W-1:0] size_words;
  logic [POS_W-1:0] read_pos;
  logic config_change;
  logic restart;
  logic quiet;
  logic idle;
  logic error;

  assign config_change = ctl.ring_base[abq_pkg::AXI_ADDR_W-1:BLOCK_BYTE_W] != base_blocks
      || ctl.ring_size[OFFSET_W-1:BLOCK_BYTE_W] != size_blocks;

  // Positions restart at 0 the cycle after a new ring is taken. A ring written in the error state
  // waits for the release, so the words completed in the old ring are reported there first. RUN
  // here, and for the drain below, is the run state that arrives with the records.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      base_blocks <= '0;
      size_blocks <= '0;
      restart <= 1'b0;
    end else begin
      restart <= 1'b0;
      if (config_change && !rec.run && quiet && !error && !restart) begin
        base_blocks <= ctl.ring_base[abq_pkg::AXI_ADDR_W-1:BLOCK_BYTE_W];
        size_blocks <= ctl.ring_size[OFFSET_W-1:BLOCK_BYTE_W];
        restart <= 1'b1;
      end
    end
  end

  assign ring_base  = {base_blocks, BLOCK_BYTE_W'(0)};
  assign size_words = {size_blocks, BLOCK_WORD_W'(0)};
  assign read_pos   = ctl.ring_rd[OFFSET_W-1:$clog2(WORD_BYTES)];

  // Admission timestamps
  logic [STAMP_W-1:0] now;

  always_ff @(posedge clk) begin
    if (!rst_n) now <= '0;
    else now <= now + 1'b1;
  end

  // Admission
  abq_pkg::record_t [2:0] pack_word;
  logic [1:0] pack_beat_valid;
  logic [1:0][SLOT_INDEX_W-1:0] pack_beat_slot;
  half_sel_e [1:0] pack_beat_low;
  half_sel_e [1:0] pack_beat_high;
  half_sel_e pack_hold_load;
  logic pack_desc_valid;
  burst_t pack_desc;
  logic marker_push;
  marker_t marker_value;
  logic [DROP_W-1:0] records_admitted;
  logic admit_busy;
  logic admit_intake;
  logic halt;
  logic error_jump;
  logic jump;
  logic [POS_W-1:0] error_pos;
  logic [POS_W-1:0] jump_pos;
  logic loss_valid;
  logic [DROP_W-1:0] loss_records;
  marker_t loss_marker;
  logic slot_release;
  logic credit_release;
  logic [MARKER_COUNT_W-1:0] marker_release;

  assign jump = error_jump || restart;
  assign jump_pos = restart ? '0 : error_pos;

  abq_dma_admit #(
      .BUFFER_BEATS(BUFFER_BEATS),
      .CREDITS(CREDITS),
      .POS_W(POS_W),
      .BLOCK_BYTES(BLOCK_BYTES)
  ) u_admit (
      .clk(clk),
      .rst_n(rst_n),
      .rec_valid(rec.valid),
      .rec_word(rec.word),
      .rec_frame_start(rec.frame_start),
      .run(rec.run),
      .size_blocks(size_blocks),
      .read_pos(read_pos),
      .irq_timeout(ctl.irq_timeout),
      .now(now),
      .halt(halt),
      .jump(jump),
      .jump_pos(jump_pos),
      .loss_valid(loss_valid),
      .loss_records(loss_records),
      .loss_marker(loss_marker),
      .slot_release(slot_release),
      .credit_release(credit_release),
      .marker_release(marker_release),
      .pack_word(pack_word),
      .pack_beat_valid(pack_beat_valid),
      .pack_beat_slot(pack_beat_slot),
      .pack_beat_low(pack_beat_low),
      .pack_beat_high(pack_beat_high),
      .pack_hold_load(pack_hold_load),
      .pack_desc_valid(pack_desc_valid),
      .pack_desc(pack_desc),
      .marker_push(marker_push),
      .marker_value(marker_value),
      .records_admitted(records_admitted),
      .drop_ring(ctl.drop_ring),
      .drop_buffer(ctl.drop_buffer),
      .drop_bus(ctl.drop_bus),
      .ring_drop_pulse(ctl.ring_drop_pulse),
      .buffer_drop_pulse(ctl.buffer_drop_pulse),
      .busy(admit_busy),
      .intake(admit_intake)
  );

  // Packer and buffer banks
  logic [1:0] bank_write;
  logic [1:0][ROW_W-1:0] bank_write_row;
  logic [1:0][abq_pkg::AXI_DATA_W-1:0] bank_write_data;
  logic [1:0] bank_read;
  logic [ROW_W-1:0] bank_read_row;
  logic [1:0][abq_pkg::AXI_DATA_W-1:0] bank_rdata;

  abq_dma_pack #(
      .BUFFER_BEATS(BUFFER_BEATS)
  ) u_pack (
      .clk(clk),
      .word(pack_word),
      .beat_valid(pack_beat_valid),
      .beat_slot(pack_beat_slot),
      .beat_low(pack_beat_low),
      .beat_high(pack_beat_high),
      .hold_load(pack_hold_load),
      .bank_write(bank_write),
      .bank_row(bank_write_row),
      .bank_data(bank_write_data)
  );

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    abq_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(abq_pkg::AXI_DATA_W)
    ) u_ram (
        .clk(clk),
        .en(bank_write[bank] || bank_read[bank]),
        .we(bank_write[bank]),
        .addr(bank_write[bank] ? bank_write_row[bank] : bank_read_row),
        .wdata(bank_write_data[bank]),
        .rdata(bank_rdata[bank])
    );
  end

  // AXI engine
  logic wb_request;
  logic wb_taken;
  logic [POS_W-1:0] ring_wr;
  logic b_event;
  logic [1:0] b_resp;
  issued_t b_entry;
  logic [OUTSTANDING_W-1:0] outstanding;
  logic bus_quiet;
  logic axi_busy;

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
      .ring_base(ring_base),
      .size_words(size_words),
      .halt(halt),
      .jump(jump),
      .jump_pos(jump_pos),
      .wb_request(wb_request),
      .wb_addr(ctl.wb_addr[abq_pkg::AXI_ADDR_W-1:3]),
      .wb_pos(ring_wr),
      .wb_taken(wb_taken),
      .bank_busy(bank_write),
      .bank_read(bank_read),
      .read_row(bank_read_row),
      .bank_rdata(bank_rdata),
      .axi(axi),
      .b_event(b_event),
      .b_resp(b_resp),
      .b_entry(b_entry),
      .slot_release(slot_release),
      .outstanding(outstanding),
      .bus_quiet(bus_quiet),
      .busy(axi_busy)
  );

  // Completion, reports and errors
  logic report_busy;

  abq_dma_report #(
      .POS_W(POS_W)
  ) u_report (
      .clk(clk),
      .rst_n(rst_n),
      .b_event(b_event),
      .b_resp(b_resp),
      .b_entry(b_entry),
      .run(rec.run),
      .ring_base(ring_base),
      .size_words(size_words),
      .wb_enable(ctl.wb_enable),
      .wb_addr(ctl.wb_addr[abq_pkg::AXI_ADDR_W-1:3]),
      .irq_count(ctl.irq_count),
      .irq_timeout(ctl.irq_timeout),
      .error_clear(ctl.error_clear),
      .restart(restart),
      .now(now),
      .marker_push(marker_push),
      .marker_value(marker_value),
      .records_admitted(records_admitted),
      .drained(!admit_busy && !axi_busy),
      .bus_quiet(bus_quiet),
      .wb_request(wb_request),
      .wb_taken(wb_taken),
      .ring_wr(ring_wr),
      .ring_pulse(ctl.ring_pulse),
      .error(error),
      .error_pulse(ctl.error_pulse),
      .error_resp(ctl.error_resp),
      .error_addr(ctl.error_addr),
      .halt(halt),
      .jump(error_jump),
      .jump_pos(error_pos),
      .loss_valid(loss_valid),
      .loss_records(loss_records),
      .loss_marker(loss_marker),
      .credit_release(credit_release),
      .marker_release(marker_release),
      .busy(report_busy)
  );

  // Status. A new ring may be taken while records still reach the port, as they can in the first
  // cycles after reset, but IDLE stays clear for them. In the error state admission only drops
  // records, so IDLE ignores it there.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quiet <= 1'b0;
      idle  <= 1'b0;
    end else begin
      quiet <= !admit_busy && !axi_busy && !report_busy;
      idle  <= (error || (!admit_busy && !admit_intake)) && !axi_busy && !report_busy;
    end
  end

  assign ctl.ring_wr = 32'({ring_wr, $clog2(WORD_BYTES)'(0)});
  assign ctl.idle = idle;
  assign ctl.error = error;
  assign ctl.bursts_outstanding = 5'(outstanding);

endmodule
