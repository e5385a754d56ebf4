// Checker of the record DMA: AXI write rules, the host ring and the reports at run ends
module abq_dma_chk #(
    parameter int unsigned MAX_BURSTS = 16,
    parameter int unsigned OFFSET_W   = 32
) (
    input logic clk,
    input logic rst_n,

    // Ring registers
    input logic [39:0] ring_base,
    input logic [31:0] ring_size,
    input logic [31:0] ring_rd,
    input logic [31:0] ring_wr,
    input logic [39:0] wb_addr,
    input logic [31:0] drop_ring,
    input logic [31:0] drop_buffer,
    input logic [31:0] drop_bus,
    input logic idle,
    input logic error,
    input logic [abq_pkg::LANES-1:0] rec_valid,
    input logic [4:0] bursts_outstanding,

    // Run ends and their reports
    input logic rec_run,
    input logic [1:0] words_taken,
    input logic b_event,
    input logic [1:0] b_resp,
    input logic b_writeback,
    input logic [abq_dma_pkg::BURST_WORDS_W-1:0] b_words,
    input logic jump,
    input logic report,
    input logic end_due,
    input logic unreported_zero,
    input logic wb_busy,

    // AXI4 write channels
    input logic [3:0] awid,
    input logic [39:0] awaddr,
    input logic [7:0] awlen,
    input logic [2:0] awsize,
    input logic [1:0] awburst,
    input logic [3:0] awcache,
    input logic [2:0] awprot,
    input logic awvalid,
    input logic awready,
    input logic [127:0] wdata,
    input logic [15:0] wstrb,
    input logic wlast,
    input logic wvalid,
    input logic wready,
    input logic bvalid,
    input logic bready
);

  typedef struct {
    logic [39:0] addr;
    logic [7:0]  len;
  } burst_s;

  logic aw_fire;
  logic w_fire;
  logic b_fire;

  assign aw_fire = awvalid && awready;
  assign w_fire  = wvalid && wready;
  assign b_fire  = bvalid && bready;

  // Bursts accepted on AW whose W beats are not all sent. W may run ahead on the AW being
  // presented; once all its beats are out it is not queued when accepted.
  burst_s accepted[$];
  int unsigned outstanding;
  int unsigned beat;
  logic presented_done;
  logic w_known;
  logic aw_queued;
  burst_s w_burst;

  always_comb begin
    w_known   = accepted.size() != 0 || (awvalid && !presented_done);
    w_burst   = accepted.size() != 0 ? accepted[0] : '{addr: awaddr, len: awlen};
    aw_queued = aw_fire && !(accepted.size() == 0 && (presented_done || (w_fire && wlast)));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted.delete();
      outstanding <= 0;
      beat <= 0;
      presented_done <= 1'b0;
    end else begin
      outstanding <= outstanding + 32'(aw_fire) - 32'(b_fire);
      if (w_fire) beat <= wlast ? 0 : beat + 1;
      if (aw_fire) presented_done <= 1'b0;
      else if (w_fire && wlast && accepted.size() == 0) presented_done <= 1'b1;
      if (w_fire && wlast && accepted.size() != 0) void'(accepted.pop_front());
      if (aw_queued) accepted.push_back('{addr: awaddr, len: awlen});
    end
  end

  // Ring in words; a host that moved RING_RD outside [RING_RD, RING_WR] voids the ring checks
  longint unsigned ring_words;
  longint unsigned read_word;
  longint unsigned write_word;
  logic host_legal;
  logic [31:0] last_rd;
  logic [39:0] last_base;
  logic [31:0] last_size;
  logic [31:0] last_wr;
  logic out_of_reset;
  logic [2:0] config_age;
  logic config_settled;

  function automatic longint unsigned ring_mod(input longint signed value,
                                               input longint unsigned size);
    longint signed size_signed;
    size_signed = longint'(size);
    return longint'(((value % size_signed) + size_signed) % size_signed);
  endfunction

  // Properties that look back or ahead start one cycle after a reset
  abq_chk_reset u_reset (
      .clk         (clk),
      .rst_n       (rst_n),
      .out_of_reset(out_of_reset)
  );

  // A new ring is taken a few cycles after it is written, with every position back at 0
  assign config_settled = &config_age && ring_base == last_base && ring_size == last_size;
  assign ring_words = longint'(ring_size[OFFSET_W-1:8]) * 32;
  assign read_word = longint'(ring_rd[OFFSET_W-1:3]);
  assign write_word = longint'(ring_wr[OFFSET_W-1:3]);

  always_ff @(posedge clk) begin
    last_rd <= ring_rd;
    last_base <= ring_base;
    last_size <= ring_size;
    last_wr <= ring_wr;
    if (!rst_n || ring_base != last_base || ring_size != last_size) config_age <= '0;
    else if (!(&config_age)) config_age <= config_age + 1'b1;
    if (!rst_n || ring_base != last_base || ring_size != last_size) begin
      host_legal <= 1'b1;
    end else if (ring_rd != last_rd) begin
      if (ring_words == 0 || read_word >= ring_words || ring_mod(
              longint'(read_word) - longint'(last_rd[OFFSET_W-1:3]), ring_words
          ) > ring_mod(
              longint'(write_word) - longint'(last_rd[OFFSET_W-1:3]), ring_words
          )) begin
        host_legal <= 1'b0;
      end
    end
  end

  // Entries written by the current W beat
  logic [39:0] beat_addr;
  logic [1:0] half_written;
  logic [1:0] half_in_ring;
  logic [1:0] half_outside_free;
  longint unsigned half_entry[2];

  always_comb begin
    beat_addr = {w_burst.addr[39:4] + 36'(beat), 4'b0000};
    half_written = {wstrb[8] || wstrb[15], wstrb[0] || wstrb[7]};
    for (int half = 0; half < 2; half++) begin
      logic [40:0] entry_addr;
      entry_addr = {1'b0, beat_addr} + 41'(8 * half);
      half_in_ring[half] = ring_words != 0 && entry_addr >= {1'b0, ring_base}
          && entry_addr < {1'b0, ring_base} + 41'(ring_words * 8);
      half_entry[half] = half_in_ring[half] ? longint'(41'(entry_addr - {1'b0, ring_base}) >> 3) : 0;
      half_outside_free[half] = half_in_ring[half] && half_written[half] &&
          ring_mod(longint'(half_entry[half]) - longint'(write_word), ring_words) >=
          ring_mod(longint'(read_word) - longint'(write_word) - 1, ring_words);
    end
  end

  // Frame-start first words as written, to check where RING_WR stops
  bit frame_first[longint unsigned];
  logic wr_moved;
  logic wr_inside_frame;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_first.delete();
    end else if (w_fire) begin
      for (int half = 0; half < 2; half++) begin
        if (half_in_ring[half] && half_written[half]) begin
          frame_first[half_entry[half]] = abq_pkg::is_frame_first(wdata[64*half+:64]);
        end
      end
    end
  end

  always_comb begin
    longint unsigned prior;
    wr_moved = out_of_reset && ring_wr != last_wr && config_settled && ring_wr != 0;
    prior = ring_words != 0 ? ring_mod(longint'(write_word) - 1, ring_words) : 0;
    wr_inside_frame = frame_first.exists(prior) ? frame_first[prior] : 1'b0;
  end

  // AXI channel rules
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset && awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst, awcache, awprot}
  ));

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset && wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ));

  a_aw_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> awid == '0 && awsize == 3'd4 && awburst == 2'b01 && awcache == 4'b0011
          && awprot == '0 && awlen < 8'd16);

  a_burst_in_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> {1'b0, awaddr[7:4]} + awlen[4:0] < 5'd16);

  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
      outstanding <= MAX_BURSTS && 32'(bursts_outstanding) >= outstanding);

  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> outstanding != 0);

  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> w_known);

  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      wvalid && w_known |-> wlast == (beat == 32'(w_burst.len)));

  a_wstrb_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      wvalid |-> wstrb[7:0] inside {8'h00, 8'hFF} && wstrb[15:8] inside {8'h00, 8'hFF}
          && wstrb != '0);

  a_write_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_fire && w_known && !(|half_in_ring) |-> w_burst.len == '0
          && {w_burst.addr[39:3], 3'b000} == {wb_addr[39:3], 3'b000}
          && half_written == (wb_addr[3] ? 2'b10 : 2'b01));

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !awvalid && !wvalid && !bready);

  // Host ring
  a_ring_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_fire && w_known && host_legal && config_settled |-> half_outside_free == '0);

  a_ring_wr_record :
  assert property (@(posedge clk) disable iff (!rst_n) wr_moved |-> !wr_inside_frame);

  a_ring_wr_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_words != 0 && config_settled |-> ring_wr[2:0] == '0
          && longint'(write_word) < ring_words);

  a_drops_monotone :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset |-> drop_ring >= $past(
      drop_ring
  ) && drop_buffer >= $past(
      drop_buffer
  ) && drop_bus >= $past(
      drop_bus
  ));

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> outstanding == 0 && !awvalid && !wvalid);

  // IDLE is registered, so these two edges are where it could lag. Records that reach the port
  // in the error state are dropped at once and leave IDLE alone.
  a_idle_after_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset && rec_valid != '0 && !error |=> !idle);

  a_idle_at_release :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset && $fell(error) |-> !idle);

  // Run ends, counted in words: each fall of the run state after a run that wrote a word waits
  // until the words answered OKAY reach the words taken up to the fall, and must then be
  // reported. Runs cut short by a bus error are only owed some report after the release.
  typedef struct {
    longint unsigned target;
    int unsigned ready_age;
  } run_end_s;

  run_end_s run_ends[$];
  longint unsigned words_admitted;
  longint unsigned words_answered;
  logic run_seen;
  logic run_wrote;
  logic lost_owed;
  logic run_fell;
  logic head_ready;
  int unsigned head_age;
  logic end_report;
  logic b_bad;

  assign run_fell = run_seen && !rec_run;
  always_comb begin
    head_ready = 1'b0;
    head_age   = 0;
    if (run_ends.size() != 0) begin
      head_ready = words_answered >= run_ends[0].target;
      head_age   = run_ends[0].ready_age;
    end
  end

  assign end_report = report && end_due;
  assign b_bad = b_event && b_resp != 2'b00;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_ends.delete();
      words_admitted <= 0;
      words_answered <= 0;
      run_seen <= 1'b0;
      run_wrote <= 1'b0;
      lost_owed <= 1'b0;
    end else begin
      automatic longint unsigned admitted = words_admitted + longint'(words_taken);
      automatic longint unsigned answered = words_answered;
      if (b_event && !b_bad && !b_writeback && !error) answered += longint'(b_words);
      run_seen  <= rec_run;
      run_wrote <= !run_fell && (run_wrote || words_taken != '0);

      // Ends met by this cycle's report, or with every answered word already reported
      if (end_report) begin
        while (run_ends.size() != 0 && words_answered >= run_ends[0].target) begin
          void'(run_ends.pop_front());
        end
        lost_owed <= 1'b0;
      end else if (!error && !end_due) begin
        lost_owed <= 1'b0;
      end
      if (!end_report && !error && unreported_zero) begin
        while (run_ends.size() != 0 && words_answered >= run_ends[0].target
               && run_ends[0].ready_age >= 2) begin
          void'(run_ends.pop_front());
        end
      end
      foreach (run_ends[index]) begin
        if (words_answered >= run_ends[index].target) run_ends[index].ready_age++;
      end

      if (error && run_ends.size() != 0) begin
        run_ends.delete();
        lost_owed <= 1'b1;
      end
      if (run_fell && (run_wrote || words_taken != '0)) begin
        if (error) lost_owed <= 1'b1;
        else run_ends.push_back('{target: admitted, ready_age: 0});
      end

      // A rewind or a new ring starts both counts again at the completed position
      words_admitted <= jump ? answered : admitted;
      words_answered <= answered;
    end
  end

  a_record_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid != '0 |-> rec_run);

  a_end_report_after_run :
  assert property (@(posedge clk) disable iff (!rst_n) end_report |-> head_ready || lost_owed);

  a_end_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_ready && head_age >= 2 && !error && !wb_busy && !b_bad
      |-> end_report || unreported_zero);

endmodule

bind abq_dma abq_dma_chk #(
    .MAX_BURSTS(MAX_BURSTS),
    .OFFSET_W  (OFFSET_W)
) u_abq_dma_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ring_base(ctl.ring_base),
    .ring_size(ctl.ring_size),
    .ring_rd(ctl.ring_rd),
    .ring_wr(ctl.ring_wr),
    .wb_addr(ctl.wb_addr),
    .drop_ring(ctl.drop_ring),
    .drop_buffer(ctl.drop_buffer),
    .drop_bus(ctl.drop_bus),
    .idle(ctl.idle),
    .error(ctl.error),
    .rec_valid(rec.valid),
    .bursts_outstanding(ctl.bursts_outstanding),
    .rec_run(rec.run),
    .words_taken(u_admit.take_words),
    .b_event(b_event),
    .b_resp(b_resp),
    .b_writeback(b_entry.writeback),
    .b_words(b_entry.burst.words),
    .jump(jump),
    .report(u_report.report),
    .end_due(u_report.end_due),
    .unreported_zero(u_report.unreported == '0),
    .wb_busy(u_report.wb_busy),
    .awid(axi.awid),
    .awaddr(axi.awaddr),
    .awlen(axi.awlen),
    .awsize(axi.awsize),
    .awburst(axi.awburst),
    .awcache(axi.awcache),
    .awprot(axi.awprot),
    .awvalid(axi.awvalid),
    .awready(axi.awready),
    .wdata(axi.wdata),
    .wstrb(axi.wstrb),
    .wlast(axi.wlast),
    .wvalid(axi.wvalid),
    .wready(axi.wready),
    .bvalid(axi.bvalid),
    .bready(axi.bready)
);
