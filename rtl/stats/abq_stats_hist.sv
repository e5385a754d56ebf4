// Residual-phase histogram of one data input, two banks of 256 bins
//
// Bin updates wait in a short queue and leave it one per cycle into a
// three-stage read-modify-write: a RAM word of two bins is read, the count
// is added in the next cycle and the word is written in the one after. A read
// does not see the two updates still ahead of it, so we compare against them
// at the read and forward their halves of the word in place of the RAM's.
// Each bin of each bank has a valid bit, so a bank is cleared in one cycle.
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

    // A record whose update was dropped, one cycle late
    output logic drop_record
);
  import abq_pkg::*;

  localparam int unsigned BINS = 256;
  localparam int unsigned BIN_W = 8;
  localparam int unsigned HALVES = 2;
  localparam int unsigned WORDS = BINS / HALVES;
  localparam int unsigned WORD_ADDR_W = BIN_W - 1;
  localparam int unsigned HALF_W = 32;
  localparam int unsigned BANKS = 2;
  localparam int unsigned INDEX_W = $clog2(DEPTH);
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);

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
  logic full;
  logic [1:0] offer_count;
  logic [1:0] push_count;
  logic dropped;
  entry_t push_first;
  entry_t push_second;
  logic pop;
  entry_t head;

  // Sources of each half of the word at the add, one-hot or none
  localparam int unsigned SOURCES = 4;
  localparam int unsigned SOURCE_WRITE = 0;
  localparam int unsigned SOURCE_WRITTEN = 1;
  localparam int unsigned SOURCE_BANK0 = 2;
  localparam int unsigned SOURCE_BANK1 = 3;

  // Read-modify-write
  logic [BANKS-1:0][BINS-1:0] bin_valid;
  logic [HALVES-1:0][SOURCES-1:0] read_select;
  logic [HALVES-1:0][1:0] read_step;
  logic add_valid;
  logic [BIN_W-1:0] add_bin;
  logic add_bank;
  logic [HALVES-1:0][SOURCES-1:0] add_select;
  logic [HALVES-1:0][1:0] add_step;
  logic [HALVES-1:0][COUNT_W-1:0] add_base;
  logic [HALVES-1:0][COUNT_W:0] add_sum;
  logic write_valid;
  logic [BIN_W-1:0] write_bin;
  logic write_bank;
  logic [HALVES-1:0][COUNT_W-1:0] write_word;
  logic [HALVES-1:0][COUNT_W-1:0] written_word;

  // RAM ports
  logic [BANKS-1:0] ram_read;
  logic [BANKS-1:0][WORD_ADDR_W-1:0] ram_read_addr;
  logic [BANKS-1:0] ram_write;
  logic [HALVES-1:0][HALF_W-1:0] ram_wdata;
  logic [BANKS-1:0][HALVES-1:0][HALF_W-1:0] ram_rdata;
  logic [BANKS-1:0][HALVES-1:0] window_select;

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

  // The head leaves in every cycle in which the queue holds one, so a full
  // queue still takes one entry. Only a second entry can be dropped.
  assign pop  = level != '0;
  assign head = slots[read_index];
  assign full = level == LEVEL_W'(DEPTH);

  always_comb begin
    push_count = offer_count;
    dropped = 1'b0;
    if (full && offer_count == 2'd2) begin
      push_count = 2'd1;
      dropped = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_record <= 1'b0;
    end else begin
      drop_record <= dropped;
    end
  end

  // A push into a full queue takes the slot its head leaves, so the set of
  // its valid bit comes after the clear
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

  // Read stage. The RAM returns a word as it was before the write of the
  // same cycle, so the two entries now in the add and write stages are
  // missing from it. A half that neither of them updated still holds the
  // right count, because each write carries the other half through. The
  // source of each half is chosen here, a cycle ahead of its use, and the
  // half of this entry starts from 0 while its bin is cleared.
  always_comb begin
    for (int h = 0; h < HALVES; h++) begin
      logic [BIN_W-1:0] half_bin;
      logic from_write;
      logic from_written;
      logic own;
      logic keep;
      half_bin = {head.bin[BIN_W-1:1], 1'(h)};
      from_write = add_valid && add_bank == head.bank && add_bin == half_bin;
      from_written = write_valid && write_bank == head.bank && write_bin == half_bin;
      own = head.bin[0] == 1'(h);
      keep = !own || bin_valid[head.bank][head.bin];
      read_select[h][SOURCE_WRITE] = from_write;
      read_select[h][SOURCE_WRITTEN] = !from_write && from_written;
      read_select[h][SOURCE_BANK0] = !from_write && !from_written && keep && !head.bank;
      read_select[h][SOURCE_BANK1] = !from_write && !from_written && keep && head.bank;
      read_step[h] = !own ? 2'd0 : head.twice ? 2'd2 : 2'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      add_valid   <= 1'b0;
      write_valid <= 1'b0;
    end else begin
      add_valid   <= pop;
      write_valid <= add_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      add_bin    <= head.bin;
      add_bank   <= head.bank;
      add_select <= read_select;
      add_step   <= read_step;
    end
  end

  // Add stage. Both halves go through an adder, the other one with a step
  // of 0, so that no select fans out across the whole word.
  always_comb begin
    for (int h = 0; h < HALVES; h++) begin
      add_base[h] = ({COUNT_W{add_select[h][SOURCE_WRITE]}} & write_word[h])
          | ({COUNT_W{add_select[h][SOURCE_WRITTEN]}} & written_word[h])
          | ({COUNT_W{add_select[h][SOURCE_BANK0]}} & ram_rdata[0][h][COUNT_W-1:0])
          | ({COUNT_W{add_select[h][SOURCE_BANK1]}} & ram_rdata[1][h][COUNT_W-1:0]);
      add_sum[h] = {1'b0, add_base[h]} + (COUNT_W + 1)'(add_step[h]);
    end
  end

  // Write stage
  always_ff @(posedge clk) begin
    if (add_valid) begin
      write_bin  <= add_bin;
      write_bank <= add_bank;
      for (int h = 0; h < HALVES; h++) begin
        write_word[h] <= add_sum[h][COUNT_W] ? '1 : add_sum[h][COUNT_W-1:0];
      end
    end
    if (write_valid) begin
      written_word <= write_word;
    end
  end

  // Valid bits. A clear only hits the new active bank, which owes no update
  // when it is cleared.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bin_valid <= '0;
    end else begin
      if (write_valid) begin
        bin_valid[write_bank][write_bin] <= 1'b1;
      end
      if (clear) begin
        bin_valid[clear_bank] <= '0;
      end
    end
  end

  // Ports of each bank. The window reads the frozen bank only once it owes
  // no update, so it never meets an update read on the same bank.
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      ram_read[b] = (pop && head.bank == 1'(b)) || (window_read && window_bank == 1'(b));
      ram_read_addr[b] = window_bin[BIN_W-1:1];
      if (pop && head.bank == 1'(b)) begin
        ram_read_addr[b] = head.bin[BIN_W-1:1];
      end
      ram_write[b] = write_valid && write_bank == 1'(b);
    end
    for (int h = 0; h < HALVES; h++) begin
      ram_wdata[h] = HALF_W'(write_word[h]);
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    abq_ram_1r1w #(
        .DEPTH(WORDS),
        .WIDTH(HALVES * HALF_W)
    ) u_ram (
        .clk  (clk),
        .we   (ram_write[b]),
        .waddr(write_bin[BIN_W-1:1]),
        .wdata(ram_wdata),
        .re   (ram_read[b]),
        .raddr(ram_read_addr[b]),
        .rdata(ram_rdata[b])
    );
  end

  // Window answer in the cycle after its read
  always_ff @(posedge clk) begin
    if (window_read) begin
      for (int b = 0; b < BANKS; b++) begin
        for (int h = 0; h < HALVES; h++) begin
          window_select[b][h] <= bin_valid[window_bank][window_bin] && window_bank == 1'(b)
              && window_bin[0] == 1'(h);
        end
      end
    end
  end

  always_comb begin
    window_data = '0;
    for (int b = 0; b < BANKS; b++) begin
      for (int h = 0; h < HALVES; h++) begin
        window_data = window_data | ({HALF_W{window_select[b][h]}} & ram_rdata[b][h]);
      end
    end
  end

  // Updates still owed to the frozen bank
  always_comb begin
    frozen_pending = (add_valid && add_bank != active_bank)
        || (write_valid && write_bank != active_bank);
    for (int k = 0; k < DEPTH; k++) begin
      if (slot_valid[k] && slots[k].bank != active_bank) begin
        frozen_pending = 1'b1;
      end
    end
  end

endmodule
