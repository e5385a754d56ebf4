// AXI4 write subordinate over a sparse host memory, with manager checks
module abq_tb_axi_mem
  import abq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [AXI_ID_W-1:0] awid,
    input logic [AXI_ADDR_W-1:0] awaddr,
    input logic [AXI_LEN_W-1:0] awlen,
    input logic [2:0] awsize,
    input logic [1:0] awburst,
    input logic [3:0] awcache,
    input logic [2:0] awprot,
    input logic awvalid,
    output logic awready,
    input logic [AXI_DATA_W-1:0] wdata,
    input logic [AXI_STRB_W-1:0] wstrb,
    input logic wlast,
    input logic wvalid,
    output logic wready,
    output logic [AXI_ID_W-1:0] bid,
    output logic [1:0] bresp,
    output logic bvalid,
    input logic bready
);
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam int BEAT_BYTES = AXI_DATA_W / 8;
  localparam int BLOCK_BYTES = 256;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [AXI_ADDR_W-1:0] address;
    int beats;
    longint accepted;
  } burst_t;

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strobe;
    logic last;
    longint number;
  } beat_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [1:0] resp;
    longint due;
    bit writeback;
    logic [AXI_ADDR_W-1:0] address;
    int beats;
  } response_t;

  // Behaviour set by the script
  int accept_pct = 100;
  int b_latency_max = 4;
  int stall_every = 0;
  int stall_len = 0;
  longint error_beat = -1;
  logic [1:0] error_resp = RESP_SLVERR;
  int error_writeback = 0;
  int error_under_writeback = 0;
  bit log_bursts = 0;

  // Host memory, one 64-bit word per key (byte address / 8)
  logic [63:0] memory[longint unsigned];

  burst_t bursts[$];
  beat_t beats[$];
  response_t responses[$];
  int outstanding = 0;
  longint beat_count = 0;
  longint burst_count = 0;
  longint last_due = 0;

  // Outputs for the next cycle, decided at the falling edge
  logic next_awready = 1'b0;
  logic next_wready = 1'b0;
  logic next_bvalid = 1'b0;
  logic [AXI_ID_W-1:0] next_bid = '0;
  logic [1:0] next_bresp = '0;

  // Previous cycle, for the stability checks
  logic aw_waiting = 1'b0;
  longint aw_valid_since = -1;
  logic [AXI_ADDR_W+AXI_LEN_W+AXI_ID_W+12-1:0] aw_held = '0;
  logic w_waiting = 1'b0;
  logic [AXI_DATA_W+AXI_STRB_W:0] w_held = '0;

  bit in_reset = 0;

  initial begin
    awready = 1'b0;
    wready = 1'b0;
    bvalid = 1'b0;
    bid = '0;
    bresp = '0;
  end

  task automatic configure(input string key, input longint value);
    case (key)
      "accept_pct": accept_pct = int'(value);
      "b_latency_max": b_latency_max = int'(value);
      "stall_every": stall_every = int'(value);
      "stall_len": stall_len = int'(value);
      "error_at_beat": error_beat = value;
      "error_clear": error_beat = -1;
      "error_writeback": error_writeback = int'(value);
      "error_under_writeback": error_under_writeback = int'(value);
      "log_bursts": log_bursts = value != 0;
      "error_resp": error_resp = 2'(value);
      default: abq_tb_pkg::fail($sformatf("unknown axi key %s", key));
    endcase
  endtask

  // Backdoor for the host
  function automatic bit read_word(input logic [AXI_ADDR_W-1:0] address, output logic [63:0] data);
    longint unsigned key;
    key  = longint'(address >> 3);
    data = '0;
    if (!memory.exists(key)) return 0;
    data = memory[key];
    return 1;
  endfunction

  function automatic void forget_word(input logic [AXI_ADDR_W-1:0] address);
    memory.delete(longint'(address >> 3));
  endfunction

  // A ring burst whose response is still queued behind a writeback about to be answered
  // fails late: its words leave memory and its queued response turns into SLVERR.
  function automatic bit fail_queued_ring_burst();
    for (int i = responses.size() - 1; i >= 0; i--) begin
      if (i == 0 && bvalid === 1'b1) break;
      if (!responses[i].writeback && responses[i].resp == RESP_OKAY) begin
        responses[i].resp = error_resp;
        for (int b = 0; b < responses[i].beats * 2 - int'(responses[i].address[3]); b++) begin
          forget_word(responses[i].address + 40'(8 * b));
        end
        abq_tb_pkg::seen($sformatf(
                         "event axi_error %0d %010h", abq_tb_pkg::cycle, responses[i].address));
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic void write_byte(input logic [AXI_ADDR_W-1:0] address, input logic [7:0] value);
    longint unsigned key;
    logic [63:0] word;
    key = longint'(address >> 3);
    word = memory.exists(key) ? memory[key] : '0;
    word[8*address[2:0]+:8] = value;
    memory[key] = word;
  endfunction

  // A word written into the ring must lie in the block's own free space
  function automatic void check_ring_word(input logic [AXI_ADDR_W-1:0] address);
    longint unsigned size;
    longint unsigned offset;
    longint unsigned free_space;
    size = abq_tb_pkg::ring_size();
    offset = longint'(address - abq_tb_pkg::ring_base());
    free_space = abq_tb_pkg::ring_distance(abq_tb_pkg::known_wr + 8, abq_tb_pkg::host_rd, size);
    if (abq_tb_pkg::ring_distance(abq_tb_pkg::known_wr, offset, size) >= free_space) begin
      abq_tb_pkg::fail($sformatf(
                       "ring entry 0x%0h written while the host owns it (RING_RD 0x%0h, RING_WR 0x%0h)",
                       offset,
                       abq_tb_pkg::host_rd,
                       abq_tb_pkg::known_wr
                       ));
    end
  endfunction

  function automatic bit in_ring(input logic [AXI_ADDR_W-1:0] first, input longint bytes);
    logic [AXI_ADDR_W-1:0] base;
    base = abq_tb_pkg::ring_base();
    return abq_tb_pkg::ring_size() != 0 && first >= base &&
        longint'(first - base) + bytes <= longint'(abq_tb_pkg::ring_size());
  endfunction

  // Retire the head burst once all its beats are here
  function automatic void complete_bursts();
    burst_t burst;
    beat_t beat;
    logic [AXI_ADDR_W-1:0] beat_address;
    logic [1:0] resp;
    bit writeback;
    bit failing;
    longint latency;
    response_t response;
    while (bursts.size() > 0 && beats.size() >= bursts[0].beats) begin
      burst = bursts.pop_front();
      writeback = burst.beats == 1 && abq_tb_pkg::wb_enabled() &&
          (burst.address == abq_tb_pkg::wb_address() ||
           burst.address == (abq_tb_pkg::wb_address() & ~40'hF));
      if (!writeback && !in_ring(burst.address, longint'(burst.beats) * BEAT_BYTES)) begin
        abq_tb_pkg::fail(
            $sformatf(
            "burst at 0x%010h of %0d beats is outside the ring", burst.address, burst.beats));
      end
      failing = 0;
      for (int i = 0; i < burst.beats; i++) begin
        if (beats[i].number == error_beat) failing = 1;
      end
      if (writeback && error_writeback > 0) begin
        error_writeback--;
        if (error_writeback == 0) failing = 1;
      end
      for (int i = 0; i < burst.beats; i++) begin
        beat = beats.pop_front();
        if (beat.last !== (i == burst.beats - 1)) begin
          abq_tb_pkg::fail($sformatf(
                           "WLAST is %b on beat %0d of %0d (burst at 0x%010h)",
                           beat.last,
                           i + 1,
                           burst.beats,
                           burst.address
                           ));
        end
        beat_address = (burst.address & ~40'hF) + 40'(16 * i);
        if (writeback) begin
          if (beat.strobe !== (burst.address[3] ? 16'hFF00 : 16'h00FF) &&
              beat.strobe !== (abq_tb_pkg::wb_address()[3] ? 16'hFF00 : 16'h00FF)) begin
            abq_tb_pkg::fail($sformatf("writeback strobes 0x%04h", beat.strobe));
          end
        end else begin
          for (int half = 0; half < 2; half++) begin
            if (beat.strobe[8*half+:8] != 8'h00 && beat.strobe[8*half+:8] != 8'hFF) begin
              abq_tb_pkg::fail(
                  $sformatf("partial word strobes 0x%04h at 0x%010h", beat.strobe, beat_address));
            end
          end
          if (beat.strobe == '0) begin
            abq_tb_pkg::fail($sformatf("beat without strobes at 0x%010h", beat_address));
          end
        end
        if (i == 0 && burst.address[3:0] != 0) begin
          for (int b = 0; b < BEAT_BYTES; b++) begin
            if (b < burst.address[3:0] && beat.strobe[b]) begin
              abq_tb_pkg::fail($sformatf("strobe below the start address 0x%010h", burst.address));
            end
          end
        end
        for (int half = 0; half < 2; half++) begin
          if (beat.strobe[8*half+:8] != 0 && !writeback)
            check_ring_word(beat_address + 40'(8 * half));
        end
        for (int b = 0; b < BEAT_BYTES; b++) begin
          if (beat.strobe[b] && $isunknown(beat.data[8*b+:8])) begin
            abq_tb_pkg::fail($sformatf("unknown write data at 0x%010h", beat_address + 40'(b)));
          end
          if (beat.strobe[b] && !failing) write_byte(beat_address + 40'(b), beat.data[8*b+:8]);
        end
      end
      // Armed once: the first writeback with a ring burst still queued ahead of it
      if (writeback && error_under_writeback != 0 && fail_queued_ring_burst()) begin
        error_under_writeback = 0;
      end
      resp = failing ? error_resp : RESP_OKAY;
      if (failing) begin
        error_beat = -1;
        abq_tb_pkg::seen($sformatf("event axi_error %0d %010h", abq_tb_pkg::cycle, burst.address));
      end
      latency = 1 + longint'(b_latency_max > 1 ? $urandom_range(b_latency_max - 1) : 0);
      response.id = burst.id;
      response.resp = resp;
      response.due = abq_tb_pkg::cycle + latency;
      if (response.due < last_due) response.due = last_due;
      last_due = response.due;
      response.writeback = writeback;
      response.address = burst.address;
      response.beats = burst.beats;
      responses.push_back(response);
    end
  endfunction

  function automatic void check_address(input burst_t burst, input logic [2:0] size,
                                        input logic [1:0] kind, input logic [3:0] cache,
                                        input logic [2:0] protection);
    longint first;
    first = longint'(burst.address & 40'hFF);
    if (size != 3'd4) abq_tb_pkg::fail($sformatf("AWSIZE %0d", size));
    if (kind != BURST_INCR) abq_tb_pkg::fail($sformatf("AWBURST %0d", kind));
    if (cache != 4'b0011) abq_tb_pkg::fail($sformatf("AWCACHE 0x%0h", cache));
    if (protection != 3'b000) abq_tb_pkg::fail($sformatf("AWPROT 0x%0h", protection));
    if (burst.id != '0) abq_tb_pkg::fail($sformatf("AWID %0d", burst.id));
    if (burst.beats > BURST_BEATS) abq_tb_pkg::fail($sformatf("AWLEN %0d", burst.beats - 1));
    if ((first & ~longint'(15)) + longint'(burst.beats) * BEAT_BYTES > BLOCK_BYTES) begin
      abq_tb_pkg::fail(
          $sformatf(
          "burst at 0x%010h of %0d beats crosses a 256-byte boundary", burst.address, burst.beats));
    end
  endfunction

  function automatic void drop_all();
    bursts.delete();
    beats.delete();
    responses.delete();
    outstanding = 0;
    last_due = 0;
    memory.delete();
    abq_tb_pkg::wb_done_count = 0;
    abq_tb_pkg::wb_done_cycle = -1;
    aw_waiting = 0;
    w_waiting = 0;
  endfunction

  // Sample the cycle that is ending and decide the next one
  always @(negedge clk) begin
    burst_t burst;
    beat_t beat;
    bit stalled;
    if (rst_n !== 1'b1) begin
      if (awvalid !== 1'b0) abq_tb_pkg::fail("AWVALID is not low while rst_n is low");
      if (wvalid !== 1'b0) abq_tb_pkg::fail("WVALID is not low while rst_n is low");
      if (bready !== 1'b0) abq_tb_pkg::fail("BREADY is not low while rst_n is low");
      if (!in_reset && abq_tb_pkg::cycle >= 0) begin
        abq_tb_pkg::seen(
            $sformatf(
            "event reset_traffic %0d %0d %0d", abq_tb_pkg::cycle, outstanding, beats.size()));
      end
      in_reset = 1;
      drop_all();
      next_awready = 1'b1;
      next_wready  = 1'b1;
      next_bvalid  = 1'b0;
    end else begin
      in_reset = 0;
      if ($isunknown(awvalid) || $isunknown(wvalid) || $isunknown(bready)) begin
        abq_tb_pkg::fail("an AXI valid or ready is unknown");
      end

      // Address channel
      if (awvalid === 1'b1 && !aw_waiting) aw_valid_since = abq_tb_pkg::cycle;
      if (aw_waiting && (awvalid !== 1'b1 ||
                         aw_held != {awaddr, awlen, awid, awsize, awburst, awcache, awprot})) begin
        abq_tb_pkg::fail("the AW request changed or left before AWREADY");
      end
      aw_waiting = awvalid === 1'b1 && awready !== 1'b1;
      aw_held = {awaddr, awlen, awid, awsize, awburst, awcache, awprot};
      if (awvalid === 1'b1 && awready === 1'b1) begin
        burst.id = awid;
        burst.address = awaddr;
        burst.beats = int'(awlen) + 1;
        burst.accepted = abq_tb_pkg::cycle;
        check_address(burst, awsize, awburst, awcache, awprot);
        bursts.push_back(burst);
        burst_count++;
        if (log_bursts) begin
          abq_tb_pkg::seen(
              $sformatf(
              "event aw %0d %010h %0d %0d", abq_tb_pkg::cycle, awaddr, burst.beats, aw_valid_since
              ));
        end
        outstanding++;
        if (outstanding > MAX_BURSTS) begin
          abq_tb_pkg::fail($sformatf("%0d bursts outstanding", outstanding));
        end
      end

      // Data channel
      if (w_waiting && (wvalid !== 1'b1 || w_held != {wdata, wstrb, wlast})) begin
        abq_tb_pkg::fail("the W beat changed or left before WREADY");
      end
      w_waiting = wvalid === 1'b1 && wready !== 1'b1;
      w_held = {wdata, wstrb, wlast};
      if (wvalid === 1'b1 && wready === 1'b1) begin
        beat_count++;
        beat.data   = wdata;
        beat.strobe = wstrb;
        beat.last   = wlast;
        beat.number = beat_count;
        beats.push_back(beat);
      end
      complete_bursts();

      // Response channel
      if (bvalid === 1'b1 && bready === 1'b1) begin
        if (responses.size() == 0) begin
          abq_tb_pkg::fail("B response without a burst");
        end else begin
          if (responses[0].writeback) begin
            abq_tb_pkg::wb_done_cycle = abq_tb_pkg::cycle;
            abq_tb_pkg::wb_done_count++;
          end
          if (log_bursts) begin
            abq_tb_pkg::seen($sformatf(
                             "event b %0d %0d %0d %010h",
                             abq_tb_pkg::cycle,
                             responses[0].resp,
                             responses[0].writeback,
                             responses[0].address
                             ));
          end
          void'(responses.pop_front());
          outstanding--;
        end
        next_bvalid = 1'b0;
      end
      if (!(bvalid === 1'b1 && bready !== 1'b1)) begin
        next_bvalid = 1'b0;
        if (responses.size() > 0 && responses[0].due <= abq_tb_pkg::cycle + 1) begin
          next_bvalid = 1'b1;
          next_bid = responses[0].id;
          next_bresp = responses[0].resp;
        end
      end

      stalled = stall_every > 0 && stall_len > 0 &&
          (abq_tb_pkg::cycle + 1) % longint'(stall_every) < longint'(stall_len);
      next_awready = !stalled && $urandom_range(99) < accept_pct;
      next_wready = !stalled && $urandom_range(99) < accept_pct;
    end
  end

  always @(posedge clk) begin
    awready <= next_awready;
    wready <= next_wready;
    bvalid <= next_bvalid;
    bid <= next_bid;
    bresp <= next_bresp;
  end

endmodule
