// AXI4 write engine: burst queue, AW issue, W beats from the buffer, B collection.
// AW takes formed bursts in order, with the pointer writeback slipped in between bursts, and
// never has more than MAX_BURSTS without a B. Every AW issued enters the issued queue; W walks
// that queue, so W data never leads its own AWVALID, and B pops it in order (all IDs are 0).
module abq_dma_axi
  import abq_dma_pkg::*;
#(
    parameter int unsigned BUFFER_BEATS = 512,
    parameter int unsigned MAX_BURSTS = 16,
    parameter int unsigned CREDITS = 48,
    parameter int unsigned POS_W = 29,
    localparam int unsigned SLOT_INDEX_W = $clog2(BUFFER_BEATS),
    localparam int unsigned ROW_W = SLOT_INDEX_W - 1,
    localparam int unsigned OUTSTANDING_W = $clog2(MAX_BURSTS + 1)
) (
    input logic clk,
    input logic rst_n,

    // Bursts from admission
    input logic   desc_push,
    input burst_t desc_data,

    // Ring and restart
    input logic [abq_pkg::AXI_ADDR_W-1:0] ring_base,
    input logic [POS_W-1:0] size_words,
    input logic halt,
    input logic jump,
    input logic [POS_W-1:0] jump_pos,

    // Pointer writeback
    input logic wb_request,
    input logic [abq_pkg::AXI_ADDR_W-1:3] wb_addr,
    input logic [POS_W-1:0] wb_pos,
    output logic wb_taken,

    // Buffer read port
    input logic [1:0] bank_busy,
    output logic [1:0] bank_read,
    output logic [ROW_W-1:0] read_row,
    input logic [1:0][abq_pkg::AXI_DATA_W-1:0] bank_rdata,

    abq_axi_wr_if.manager axi,

    // Write responses, one cycle after the handshake
    output logic b_event,
    output logic [1:0] b_resp,
    output issued_t b_entry,

    output logic slot_release,
    output logic [OUTSTANDING_W-1:0] outstanding,
    output logic bus_quiet,
    output logic busy
);

  localparam int unsigned DESC_PTR_W = CREDITS > 1 ? $clog2(CREDITS) : 1;
  localparam int unsigned DESC_COUNT_W = $clog2(CREDITS + 1);
  localparam int unsigned ISSUED_PTR_W = MAX_BURSTS > 1 ? $clog2(MAX_BURSTS) : 1;
  localparam int unsigned FIFO_COUNT_W = $clog2(W_FIFO_DEPTH + 1);
  localparam int unsigned WORD_W = abq_pkg::REC_W;

  typedef struct packed {
    logic [abq_pkg::AXI_DATA_W-1:0] data;
    logic [abq_pkg::AXI_STRB_W-1:0] strb;
    logic last;
  } beat_t;

  function automatic logic [DESC_PTR_W-1:0] desc_next(input logic [DESC_PTR_W-1:0] pointer);
    return pointer == DESC_PTR_W'(CREDITS - 1) ? '0 : pointer + 1'b1;
  endfunction

  function automatic logic [ISSUED_PTR_W-1:0] issued_next(input logic [ISSUED_PTR_W-1:0] pointer);
    return pointer == ISSUED_PTR_W'(MAX_BURSTS - 1) ? '0 : pointer + 1'b1;
  endfunction

  // Burst queue
  burst_t desc_mem[CREDITS];
  logic [DESC_PTR_W-1:0] desc_write;
  logic [DESC_PTR_W-1:0] desc_read;
  logic [DESC_COUNT_W-1:0] desc_count;
  logic desc_pop;
  burst_t desc_head;

  always_ff @(posedge clk) begin
    if (desc_push) desc_mem[desc_write] <= desc_data;
  end

  // The queue need not be a power of two deep, so the head mux covers its entries only
  always_comb begin
    desc_head = desc_mem[0];
    for (int entry = 1; entry < CREDITS; entry++) begin
      if (desc_read == DESC_PTR_W'(entry)) desc_head = desc_mem[entry];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || jump) begin
      desc_write <= '0;
      desc_read  <= '0;
      desc_count <= '0;
    end else begin
      if (desc_push) desc_write <= desc_next(desc_write);
      if (desc_pop) desc_read <= desc_next(desc_read);
      desc_count <= desc_count + DESC_COUNT_W'(desc_push) - DESC_COUNT_W'(desc_pop);
    end
  end

  // Prefetch stage: next data burst and its ring position
  logic prefetch_valid;
  burst_t prefetch_burst;
  logic [POS_W-1:1] prefetch_beat;
  logic [POS_W-1:0] issue_pos;
  logic prefetch_take;
  logic [POS_W:0] issue_sum;
  logic [POS_W:0] issue_wrapped;

  assign desc_pop = desc_count != '0 && !halt && !jump && (!prefetch_valid || prefetch_take);

  always_comb begin
    issue_sum = {1'b0, issue_pos} + (POS_W + 1)'(desc_head.words);
    issue_wrapped = issue_sum - {1'b0, size_words};
  end

  always_ff @(posedge clk) begin
    if (!rst_n || jump) begin
      prefetch_valid <= 1'b0;
      issue_pos <= rst_n ? jump_pos : '0;
    end else begin
      if (desc_pop) begin
        prefetch_valid <= 1'b1;
        issue_pos <= issue_wrapped[POS_W] ? issue_sum[POS_W-1:0] : issue_wrapped[POS_W-1:0];
      end else if (prefetch_take) begin
        prefetch_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (desc_pop) begin
      prefetch_burst <= desc_head;
      prefetch_beat  <= issue_pos[POS_W-1:1];
    end
  end

  // AW register
  logic aw_valid;
  logic aw_fire;
  logic aw_free;
  logic aw_load;
  logic load_writeback;
  logic [abq_pkg::AXI_ADDR_W-1:0] aw_addr;
  logic [abq_pkg::AXI_LEN_W-1:0] aw_len;
  issued_t issue_entry;

  assign aw_fire = aw_valid && axi.awready;
  assign aw_free = !aw_valid || aw_fire;
  assign load_writeback = aw_free && outstanding < OUTSTANDING_W'(MAX_BURSTS) && wb_request && !halt;
  assign prefetch_take = aw_free && outstanding < OUTSTANDING_W'(MAX_BURSTS) && prefetch_valid
      && !halt && !wb_request && !jump;
  assign aw_load = load_writeback || prefetch_take;
  assign wb_taken = load_writeback;

  always_comb begin
    issue_entry.writeback = load_writeback;
    issue_entry.burst = load_writeback ? '0 : prefetch_burst;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_valid <= 1'b0;
    end else if (aw_load) begin
      aw_valid <= 1'b1;
    end else if (aw_fire) begin
      aw_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load_writeback) begin
      aw_addr <= {wb_addr, 3'b000};
      aw_len  <= '0;
    end else if (prefetch_take) begin
      aw_addr <= ring_base + abq_pkg::AXI_ADDR_W'({prefetch_beat, 4'b0000});
      aw_len  <= abq_pkg::AXI_LEN_W'(prefetch_burst.beats - 1'b1);
    end
  end

  assign axi.awvalid = aw_valid && rst_n;
  assign axi.awid = '0;
  assign axi.awaddr = aw_addr;
  assign axi.awlen = aw_len;
  assign axi.awsize = AXI_SIZE_16;
  assign axi.awburst = AXI_BURST_INCR;
  assign axi.awcache = AXI_CACHE_MODIFIABLE;
  assign axi.awprot = '0;

  // Issued queue: pushed at AW load, walked by W, popped by B
  issued_t issued_mem[MAX_BURSTS];
  logic [ISSUED_PTR_W-1:0] issued_write;
  logic [ISSUED_PTR_W-1:0] issued_w;
  logic [ISSUED_PTR_W-1:0] issued_b;
  logic [OUTSTANDING_W-1:0] w_waiting;
  logic w_start;
  logic b_fire;
  logic b_pop;
  logic bready_q;

  assign b_fire = axi.bvalid && axi.bready;
  assign b_pop  = b_fire && outstanding != '0;

  always_ff @(posedge clk) begin
    if (aw_load) issued_mem[issued_write] <= issue_entry;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || jump) begin
      issued_write <= '0;
      issued_w <= '0;
      issued_b <= '0;
      outstanding <= '0;
      w_waiting <= '0;
    end else begin
      if (aw_load) issued_write <= issued_next(issued_write);
      if (w_start) issued_w <= issued_next(issued_w);
      if (b_pop) issued_b <= issued_next(issued_b);
      outstanding <= outstanding + OUTSTANDING_W'(aw_load) - OUTSTANDING_W'(b_pop);
      w_waiting   <= w_waiting + OUTSTANDING_W'(aw_load) - OUTSTANDING_W'(w_start);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bready_q <= 1'b0;
      b_event  <= 1'b0;
    end else begin
      bready_q <= 1'b1;
      b_event  <= b_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (b_pop) begin
      b_resp  <= axi.bresp;
      b_entry <= issued_mem[issued_b];
    end
  end

  assign axi.bready = bready_q && rst_n;

  // W engine: one buffer read per beat, one cycle ahead of the output FIFO
  logic w_active;
  logic w_writeback;
  logic [BURST_BEATS_W-1:0] w_left;
  logic w_first;
  logic w_low_skip;
  logic w_high_skip;
  logic [SLOT_INDEX_W-1:0] read_slot;
  logic issue;
  logic issue_last;
  logic credit_ok;
  logic [FIFO_COUNT_W-1:0] fifo_count;
  logic read_valid;
  logic read_writeback;
  logic read_bank;
  logic [abq_pkg::AXI_STRB_W-1:0] read_strb;
  logic read_last;
  logic [abq_pkg::AXI_STRB_W-1:0] issue_strb;
  issued_t w_entry;

  localparam logic [abq_pkg::AXI_STRB_W-1:0] STRB_LOW = {
    {(abq_pkg::AXI_STRB_W / 2) {1'b0}}, {(abq_pkg::AXI_STRB_W / 2) {1'b1}}
  };
  localparam logic [abq_pkg::AXI_STRB_W-1:0] STRB_HIGH = ~STRB_LOW;

  assign w_entry = issued_mem[issued_w];
  assign credit_ok = FIFO_COUNT_W'(fifo_count + FIFO_COUNT_W'(read_valid)) < FIFO_COUNT_W'(W_FIFO_DEPTH);
  assign issue = w_active && credit_ok && (w_writeback || !bank_busy[read_slot[0]]);
  assign issue_last = w_left == BURST_BEATS_W'(1);
  assign w_start = w_waiting != '0 && (!w_active || (issue && issue_last));

  always_comb begin
    if (w_writeback) issue_strb = wb_addr[3] ? STRB_HIGH : STRB_LOW;
    else if (w_first && w_low_skip) issue_strb = STRB_HIGH;
    else if (issue_last && w_high_skip) issue_strb = STRB_LOW;
    else issue_strb = '1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || jump) begin
      w_active <= 1'b0;
      read_slot <= '0;
      read_valid <= 1'b0;
      slot_release <= 1'b0;
    end else begin
      if (w_start) w_active <= 1'b1;
      else if (issue && issue_last) w_active <= 1'b0;
      if (issue && !w_writeback) read_slot <= read_slot + 1'b1;
      read_valid   <= issue;
      slot_release <= issue && !w_writeback;
    end
  end

  always_ff @(posedge clk) begin
    if (w_start) begin
      w_writeback <= w_entry.writeback;
      w_left <= w_entry.writeback ? BURST_BEATS_W'(1) : w_entry.burst.beats;
      w_first <= 1'b1;
      w_low_skip <= w_entry.burst.low_skip;
      w_high_skip <= w_entry.burst.high_skip;
    end else if (issue) begin
      w_left  <= w_left - 1'b1;
      w_first <= 1'b0;
    end
  end

  assign bank_read[0] = issue && !w_writeback && !read_slot[0];
  assign bank_read[1] = issue && !w_writeback && read_slot[0];
  assign read_row = read_slot[SLOT_INDEX_W-1:1];

  always_ff @(posedge clk) begin
    read_writeback <= w_writeback;
    read_bank <= read_slot[0];
    read_strb <= issue_strb;
    read_last <= issue_last;
  end

  // Output FIFO, head register drives W
  beat_t fifo[W_FIFO_DEPTH];
  beat_t fifo_in;
  logic [WORD_W-1:0] wb_word;
  logic w_fire;

  assign wb_word = WORD_W'({wb_pos, 3'b000});
  assign w_fire  = axi.wvalid && axi.wready;

  always_comb begin
    fifo_in.data = read_writeback ? (wb_addr[3] ? {wb_word, WORD_W'(0)} : {WORD_W'(0), wb_word})
                                  : bank_rdata[read_bank];
    fifo_in.strb = read_strb;
    fifo_in.last = read_last;
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < W_FIFO_DEPTH; i++) begin
      if (read_valid && FIFO_COUNT_W'(i) == fifo_count - FIFO_COUNT_W'(w_fire)) begin
        fifo[i] <= fifo_in;
      end else if (w_fire && i < W_FIFO_DEPTH - 1) begin
        fifo[i] <= fifo[i+1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || jump) begin
      fifo_count <= '0;
    end else begin
      fifo_count <= fifo_count + FIFO_COUNT_W'(read_valid) - FIFO_COUNT_W'(w_fire);
    end
  end

  assign axi.wvalid = fifo_count != '0 && rst_n;
  assign axi.wdata = fifo[0].data;
  assign axi.wstrb = fifo[0].strb;
  assign axi.wlast = fifo[0].last;

  // Status
  assign bus_quiet = !aw_valid && outstanding == '0 && w_waiting == '0 && !w_active && !read_valid
      && fifo_count == '0 && !b_event && !slot_release;
  assign busy = desc_count != '0 || prefetch_valid || !bus_quiet;

endmodule
