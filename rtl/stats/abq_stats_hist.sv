// Residual-phase histogram of one data input, two banks of 256 bins
//
// Bin updates wait in a short queue and are applied by read-modify-write,
// one update every two cycles: the bin is read in one cycle and written in
// the next. Each bin of each bank has a valid bit, so a bank is cleared in
// one cycle by dropping its valid bits, and a bin read while its bit is low
// counts as 0. An update that finds the queue full is dropped and reported
// on drop_records. The frozen bank is read through the window once the
// queue holds no more updates for it.
module abq_stats_hist #(
    parameter int unsigned DEPTH   = 32,
    parameter int unsigned COUNT_W = 32
) (
    input logic clk,
    input logic rst_n,

    // Records of this input in one cycle, lane 0 first
    input logic [abq_pkg::LANES-1:0]      lane_hit,
    input logic [abq_pkg::LANES-1:0][7:0] lane_bin,
    input logic                           push_bank,

    // Banks
    input  logic active_bank,
    input  logic clear,
    input  logic clear_bank,
    output logic frozen_pending,

    // Window on the frozen bank
    input  logic        window_read,
    input  logic        window_bank,
    input  logic [ 7:0] window_bin,
    output logic [31:0] window_data,

    // Records whose update was dropped, one cycle late
    output logic [1:0] drop_records
);
  import abq_pkg::*;

  localparam int unsigned BINS = 256;
  localparam int unsigned BIN_W = 8;
  localparam int unsigned RAM_W = 32;
  localparam int unsigned BANKS = 2;
  localparam int unsigned INDEX_W = $clog2(DEPTH);
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);
  localparam int unsigned STEP_W = 3;
  localparam int unsigned LOW_W = 3;
  localparam int unsigned UPPER_W = COUNT_W - LOW_W;
  localparam logic [COUNT_W:0] COUNT_MAX = {1'b0, {COUNT_W{1'b1}}};

  typedef struct packed {
    logic [BIN_W-1:0] bin;
    logic twice;
    logic bank;
  } entry_t;

  // Queue
  entry_t [DEPTH-1:0] slots;
  logic [DEPTH-1:0] slot_valid;
  logic [INDEX_W-1:0] read_index;
  logic [INDEX_W-1:0] write_index;
  logic [LEVEL_W-1:0] level;
  logic [1:0] offer_count;
  logic [1:0] push_count;
  logic [LEVEL_W:0] room;
  logic [1:0] dropped;
  entry_t push_first;
  entry_t push_second;
  logic pop;
  entry_t head;
  logic head_valid;

  // Read-modify-write
  logic write_valid;
  entry_t write_entry;
  logic fold;
  logic [STEP_W-1:0] base_step;
  logic [BANKS-1:0][BINS-1:0] bin_valid;
  logic stored_valid;
  logic [COUNT_W-1:0] stored;
  logic [UPPER_W-1:0] upper;
  logic [UPPER_W-1:0] upper_next;
  logic upper_full;
  logic [2:0][LOW_W:0] low_sum;
  logic [2:0][COUNT_W-1:0] saturated;
  logic [COUNT_W-1:0] updated;

  // RAM ports
  logic [BANKS-1:0] ram_enable;
  logic [BANKS-1:0] ram_write;
  logic [BANKS-1:0][BIN_W-1:0] ram_addr;
  logic [BANKS-1:0][RAM_W-1:0] ram_wdata;
  logic [BANKS-1:0][RAM_W-1:0] ram_rdata;
  logic window_valid;
  logic window_bank_q;

  // Two records on one bin make one entry of two counts
  always_comb begin
    push_first  = '0;
    push_second = '0;
    offer_count  = 2'd0;
    if (lane_hit[0] && lane_hit[1] && lane_bin[0] == lane_bin[1]) begin
      push_first = '{bin: lane_bin[0], twice: 1'b1, bank: push_bank};
      offer_count = 2'd1;
    end else if (lane_hit[0]) begin
      push_first  = '{bin: lane_bin[0], twice: 1'b0, bank: push_bank};
      push_second = '{bin: lane_bin[1], twice: 1'b0, bank: push_bank};
      offer_count  = lane_hit[1] ? 2'd2 : 2'd1;
    end else if (lane_hit[1]) begin
      push_first = '{bin: lane_bin[1], twice: 1'b0, bank: push_bank};
      offer_count = 2'd1;
    end
  end

  // The indices wrap by overflow
  if (DEPTH != 2 ** INDEX_W) begin : g_depth_check
    $error("abq_stats_hist: DEPTH must be a power of two");
  end

  assign head = slots[read_index];
  assign head_valid = level != '0;

  // Entries that do not fit are dropped, the second one first. The room is
  // taken before this cycle's pop to keep the pop out of the push path.
  assign room = (LEVEL_W + 1)'(DEPTH) - (LEVEL_W + 1)'(level);

  always_comb begin
    push_count = offer_count;
    dropped = 2'd0;
    if (room == '0) begin
      push_count = 2'd0;
      if (offer_count == 2'd2 || (offer_count == 2'd1 && push_first.twice)) begin
        dropped = 2'd2;
      end else if (offer_count == 2'd1) begin
        dropped = 2'd1;
      end
    end else if (room == (LEVEL_W + 1)'(1) && offer_count == 2'd2) begin
      push_count = 2'd1;
      dropped = 2'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_records <= 2'd0;
    end else begin
      drop_records <= dropped;
    end
  end

  // A read starts whenever no write is due. In the write cycle, a head on the
  // same bin is folded into the write.
  assign fold = write_valid && head_valid && head.bin == write_entry.bin
      && head.bank == write_entry.bank;
  assign pop = head_valid && (!write_valid || fold);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_index <= '0;
      write_index <= '0;
      level <= '0;
      slot_valid <= '0;
    end else begin
      if (pop) begin
        read_index <= read_index + 1'b1;
        slot_valid[read_index] <= 1'b0;
      end
      if (push_count != 2'd0) begin
        slot_valid[write_index] <= 1'b1;
      end
      if (push_count == 2'd2) begin
        slot_valid[write_index+1'b1] <= 1'b1;
      end
      write_index <= write_index + INDEX_W'(push_count);
      level <= level + LEVEL_W'(push_count) - LEVEL_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push_count != 2'd0) begin
      slots[write_index] <= push_first;
    end
    if (push_count == 2'd2) begin
      slots[write_index+1'b1] <= push_second;
    end
  end

  // Read stage to write stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid <= 1'b0;
    end else begin
      write_valid <= pop && !write_valid;
    end
  end

  // The valid bit of the bin is taken with the read. Neither a write nor a
  // clear can reach that bin before its write: no write shares the read
  // cycle, and a clear only hits the new active bank, which holds no queued
  // update when it is cleared.
  always_ff @(posedge clk) begin
    if (pop && !write_valid) begin
      write_entry  <= head;
      stored_valid <= bin_valid[head.bank][head.bin];
    end
  end

  // Saturating sums of the written entry alone and with a folded head of one
  // or two counts. All three are formed from the RAM data and the fold only
  // selects among them, because the head compare would otherwise sit in
  // front of the carry chain. A step of at most four only carries out of the
  // low bits, and the upper bits take that carry through a prefix of ANDs
  // rather than a ripple chain.
  assign base_step = write_entry.twice ? STEP_W'(2) : STEP_W'(1);
  assign upper = stored[COUNT_W-1:LOW_W];

  for (genvar i = 0; i < UPPER_W; i++) begin : g_upper
    if (i == 0) begin : g_first
      assign upper_next[i] = !upper[i];
    end else begin : g_rest
      assign upper_next[i] = upper[i] ^ (&upper[i-1:0]);
    end
  end

  assign upper_full = &upper;

  always_comb begin
    for (int k = 0; k < 3; k++) begin
      low_sum[k] = {1'b0, stored[LOW_W-1:0]} + (LOW_W + 1)'(base_step) + (LOW_W + 1)'(k);
      if (!low_sum[k][LOW_W]) saturated[k] = {upper, low_sum[k][LOW_W-1:0]};
      else if (upper_full) saturated[k] = COUNT_MAX[COUNT_W-1:0];
      else saturated[k] = {upper_next, low_sum[k][LOW_W-1:0]};
    end
  end

  assign stored = stored_valid ? ram_rdata[write_entry.bank][COUNT_W-1:0] : '0;
  always_comb begin
    if (!fold) updated = saturated[0];
    else if (head.twice) updated = saturated[2];
    else updated = saturated[1];
  end

  // Valid bits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bin_valid <= '0;
    end else begin
      if (write_valid) begin
        bin_valid[write_entry.bank][write_entry.bin] <= 1'b1;
      end
      if (clear) begin
        bin_valid[clear_bank] <= '0;
      end
    end
  end

  // Port of each bank: the update pipeline, or the window on the frozen bank
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      ram_enable[b] = 1'b0;
      ram_write[b]  = 1'b0;
      ram_addr[b]   = window_bin;
      ram_wdata[b]  = RAM_W'(updated);
      if (write_valid && write_entry.bank == 1'(b)) begin
        ram_enable[b] = 1'b1;
        ram_write[b]  = 1'b1;
        ram_addr[b]   = write_entry.bin;
      end else if (pop && !write_valid && head.bank == 1'(b)) begin
        ram_enable[b] = 1'b1;
        ram_addr[b]   = head.bin;
      end else if (window_read && window_bank == 1'(b)) begin
        ram_enable[b] = 1'b1;
      end
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    abq_ram_sp #(
        .DEPTH(BINS),
        .WIDTH(RAM_W)
    ) u_ram (
        .clk  (clk),
        .en   (ram_enable[b]),
        .we   (ram_write[b]),
        .addr (ram_addr[b]),
        .wdata(ram_wdata[b]),
        .rdata(ram_rdata[b])
    );
  end

  // Window answer in the cycle after its read
  always_ff @(posedge clk) begin
    if (window_read) begin
      window_valid  <= bin_valid[window_bank][window_bin];
      window_bank_q <= window_bank;
    end
  end

  assign window_data = window_valid ? ram_rdata[window_bank_q] : '0;

  // Updates still owed to the frozen bank
  always_comb begin
    frozen_pending = write_valid && write_entry.bank != active_bank;
    for (int k = 0; k < DEPTH; k++) begin
      if (slot_valid[k] && slots[k].bank != active_bank) begin
        frozen_pending = 1'b1;
      end
    end
  end

endmodule
