// AXI4 write memory for the DMA bench: random ready, response latency, stalls and errors
module tb_abq_dma_mem (
    input logic clk,
    input logic rst_n,
    abq_axi_wr_if.subordinate axi
);

  typedef struct {
    logic [39:0] addr;
    int unsigned len;
  } aw_s;

  typedef struct {
    logic [127:0] data;
    logic [15:0] strb;
    logic last;
  } w_s;

  typedef struct {
    longint unsigned due;
    logic [1:0] resp;
    logic [39:0] addr;
    int unsigned len;
    longint unsigned words[$];
  } b_s;

  // Knobs, set by the test
  int unsigned aw_ready_percent = 100;
  int unsigned w_ready_percent = 100;
  int unsigned b_latency_min = 1;
  int unsigned b_latency_max = 1;
  bit stall = 1'b0;
  bit write_failed_data = 1'b0;
  logic [39:0] fail_addr[$];
  logic [1:0] fail_resp = 2'b10;
  logic [39:0] watch_addr = '1;

  // Between a failing B and the release of the error state no burst counts as complete, because
  // the DMA discards them all
  bit hold_complete = 1'b0;

  // Memory, one 64-bit entry per 8-byte address; an entry exists once written
  logic [63:0] mem[longint unsigned];
  // Entries whose burst has had its B, until the host takes them
  bit complete[longint unsigned];

  // Counters
  longint unsigned cycle;
  longint unsigned aw_count;
  longint unsigned beat_count;
  longint unsigned b_count;
  longint unsigned error_count;
  longint unsigned strobe_low_only;
  longint unsigned strobe_high_only;
  longint unsigned first_cycle_handshakes;
  longint unsigned watch_responses;
  longint unsigned watch_errors;
  bit watch_last_error;

  aw_s aw_q[$];
  w_s w_q[$];
  b_s b_q[$];
  longint unsigned last_due;
  bit after_reset;

  function automatic bit take_failure(input logic [39:0] addr);
    foreach (fail_addr[i]) begin
      if (fail_addr[i] == addr) begin
        fail_addr.delete(i);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A burst is written once its AW and all its W beats are in
  task automatic complete_writes();
    while (aw_q.size() != 0 && w_q.size() > aw_q[0].len) begin
      aw_s aw;
      b_s  b;
      bit  failed;
      aw = aw_q.pop_front();
      failed = take_failure(aw.addr);
      b.addr = aw.addr;
      b.len = aw.len;
      b.resp = failed ? fail_resp : 2'b00;
      b.words = {};
      for (int unsigned beat = 0; beat <= aw.len; beat++) begin
        w_s w;
        logic [39:0] beat_addr;
        w = w_q.pop_front();
        if (w.last != (beat == aw.len))
          $error("memory: WLAST on beat %0d of %0d", beat, aw.len + 1);
        beat_addr = {aw.addr[39:4] + 36'(beat), 4'b0000};
        for (int half = 0; half < 2; half++) begin
          longint unsigned word_addr;
          word_addr = longint'(beat_addr) + 8 * half;
          if (w.strb[8*half+:8] == 8'hFF) begin
            b.words.push_back(word_addr);
            if (!failed || write_failed_data) mem[word_addr] = w.data[64*half+:64];
          end else if (w.strb[8*half+:8] != 8'h00) begin
            $error("memory: partial word strobe %h", w.strb);
          end
        end
        if (w.strb == 16'h00FF) strobe_low_only++;
        if (w.strb == 16'hFF00) strobe_high_only++;
      end
      b.due = cycle + longint'(b_latency_min) +
          longint'($urandom_range(b_latency_max - b_latency_min));
      if (b.due < last_due) b.due = last_due;
      last_due = b.due;
      b_q.push_back(b);
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_q.delete();
      w_q.delete();
      b_q.delete();
      axi.awready <= 1'b0;
      axi.wready <= 1'b0;
      axi.bvalid <= 1'b0;
      axi.bresp <= 2'b00;
      axi.bid <= '0;
      last_due = 0;
      after_reset = 1'b1;
      hold_complete = 1'b0;
    end else begin
      cycle++;
      if (after_reset && (axi.awvalid || axi.wvalid) && (axi.awready || axi.wready)) begin
        first_cycle_handshakes++;
      end
      after_reset = 1'b0;

      if (axi.awvalid && axi.awready) begin
        aw_q.push_back('{addr: axi.awaddr, len: int'(axi.awlen)});
        aw_count++;
      end
      if (axi.wvalid && axi.wready) begin
        w_q.push_back('{data: axi.wdata, strb: axi.wstrb, last: axi.wlast});
        beat_count++;
      end
      complete_writes();

      if (axi.bvalid && axi.bready) begin
        b_s done;
        done = b_q.pop_front();
        b_count++;
        if (done.resp != 2'b00) begin
          error_count++;
          hold_complete = 1'b1;
        end else if (!hold_complete) begin
          foreach (done.words[i]) complete[done.words[i]] = 1'b1;
        end
        if (done.addr == watch_addr) begin
          watch_responses++;
          watch_last_error = done.resp != 2'b00;
          if (watch_last_error) watch_errors++;
        end
      end
      if (!axi.bvalid || axi.bready) begin
        if (b_q.size() != 0 && b_q[0].due <= cycle) begin
          axi.bvalid <= 1'b1;
          axi.bresp  <= b_q[0].resp;
        end else begin
          axi.bvalid <= 1'b0;
        end
      end

      axi.awready <= !stall && $urandom_range(99) < aw_ready_percent;
      axi.wready  <= !stall && $urandom_range(99) < w_ready_percent;
    end
  end

  // Host access
  function automatic bit read_word(input longint unsigned addr, output logic [63:0] value);
    if (!mem.exists(addr)) begin
      value = '0;
      return 1'b0;
    end
    value = mem[addr];
    return 1'b1;
  endfunction

  function automatic void forget_word(input longint unsigned addr);
    if (mem.exists(addr)) mem.delete(addr);
    if (complete.exists(addr)) complete.delete(addr);
  endfunction

endmodule
