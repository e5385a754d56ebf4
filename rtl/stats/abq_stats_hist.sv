// Residual-phase histogram of one data input, two banks of 256 bins
//
// Bin updates wait in a short queue and leave it one per cycle into a
// three-stage read-modify-write: the bin is read, its count is formed in the
// next cycle and written in the one after. Each bank is two single-port RAMs
// with a live-copy bit per bin, so a read goes to the live copy and the write
// of that cycle to the other one. A read does not see the two updates still
// ahead of it, so we compare against them at the read and forward their count.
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
  localparam int unsigned RAM_W = 32;
  localparam int unsigned BANKS = 2;
  localparam int unsigned COPIES = 2;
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

  // Read-modify-write. The count at the add comes from one source at most,
  // none for a bin that reads as cleared.
  logic [BANKS-1:0][BINS-1:0] bin_valid;
  logic [BANKS-1:0][BINS-1:0] bin_copy;
  logic head_copy;
  logic read_from_write;
  logic read_from_written;
  logic [BANKS-1:0][COPIES-1:0] read_from_ram;
  logic add_valid;
  logic [BIN_W-1:0] add_bin;
  logic add_bank;
  logic add_twice;
  logic add_from_write;
  logic add_from_written;
  logic [BANKS-1:0][COPIES-1:0] add_from_ram;
  logic [COUNT_W-1:0] add_base;
  logic [COUNT_W:0] add_sum;
  logic write_valid;
  logic [BIN_W-1:0] write_bin;
  logic write_bank;
  logic write_copy;
  logic [COUNT_W-1:0] write_count;
  logic [COUNT_W-1:0] written_count;

  // RAM ports
  logic [BANKS-1:0][COPIES-1:0] ram_read;
  logic [BANKS-1:0][COPIES-1:0] ram_write;
  logic [BANKS-1:0][COPIES-1:0][BIN_W-1:0] ram_addr;
  logic [BANKS-1:0][COPIES-1:0][RAM_W-1:0] ram_rdata;
  logic window_copy;
  logic [BANKS-1:0][COPIES-1:0] window_select;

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

  // Read stage. A RAM read does not see the writes of the entries now in the
  // add and write stages, and the live-copy and valid bits of a bin are set
  // only with its write. Matches on those two entries are taken here and
  // their count is forwarded at the add.
  assign head_copy = bin_copy[head.bank][head.bin];
  assign read_from_write = add_valid && add_bin == head.bin && add_bank == head.bank;
  assign read_from_written = !read_from_write && write_valid && write_bin == head.bin
      && write_bank == head.bank;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      for (int c = 0; c < COPIES; c++) begin
        read_from_ram[b][c] = !read_from_write && !read_from_written
            && bin_valid[head.bank][head.bin] && head.bank == 1'(b) && head_copy == 1'(c);
      end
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
      add_bin <= head.bin;
      add_bank <= head.bank;
      add_twice <= head.twice;
      add_from_write <= read_from_write;
      add_from_written <= read_from_written;
      add_from_ram <= read_from_ram;
    end
  end

  // Add stage
  always_comb begin
    add_base = ({COUNT_W{add_from_write}} & write_count)
        | ({COUNT_W{add_from_written}} & written_count);
    for (int b = 0; b < BANKS; b++) begin
      for (int c = 0; c < COPIES; c++) begin
        add_base = add_base | ({COUNT_W{add_from_ram[b][c]}} & ram_rdata[b][c][COUNT_W-1:0]);
      end
    end
  end

  assign add_sum = {1'b0, add_base} + (add_twice ? (COUNT_W + 1)'(2) : (COUNT_W + 1)'(1));

  // Write stage. The write goes to the copy that no read of its bank uses
  // in this cycle.
  always_ff @(posedge clk) begin
    if (add_valid) begin
      write_bin   <= add_bin;
      write_bank  <= add_bank;
      write_count <= add_sum[COUNT_W] ? '1 : add_sum[COUNT_W-1:0];
    end
    if (write_valid) begin
      written_count <= write_count;
    end
  end

  assign write_copy = pop && head.bank == write_bank ? !head_copy : 1'b0;

  // Valid and live-copy bits. A clear only hits the new active bank, which
  // owes no update when it is cleared.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bin_valid <= '0;
      bin_copy  <= '0;
    end else begin
      if (write_valid) begin
        bin_valid[write_bank][write_bin] <= 1'b1;
        bin_copy[write_bank][write_bin]  <= write_copy;
      end
      if (clear) begin
        bin_valid[clear_bank] <= '0;
      end
    end
  end

  // Ports of each copy. The window reads the frozen bank only once it owes
  // no update, so it never meets an update read on the same bank.
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      for (int c = 0; c < COPIES; c++) begin
        ram_read[b][c] = (pop && head.bank == 1'(b) && head_copy == 1'(c))
            || (window_read && window_bank == 1'(b) && window_copy == 1'(c));
        ram_write[b][c] = write_valid && write_bank == 1'(b) && write_copy == 1'(c);
        ram_addr[b][c] = write_bin;
        if (pop && head.bank == 1'(b) && head_copy == 1'(c)) begin
          ram_addr[b][c] = head.bin;
        end else if (window_read && window_bank == 1'(b) && window_copy == 1'(c)) begin
          ram_addr[b][c] = window_bin;
        end
      end
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    for (genvar c = 0; c < COPIES; c++) begin : g_copy
      abq_ram_sp #(
          .DEPTH(BINS),
          .WIDTH(RAM_W)
      ) u_ram (
          .clk  (clk),
          .en   (ram_read[b][c] || ram_write[b][c]),
          .we   (ram_write[b][c]),
          .addr (ram_addr[b][c]),
          .wdata(RAM_W'(write_count)),
          .rdata(ram_rdata[b][c])
      );
    end
  end

  // Window answer in the cycle after its read
  assign window_copy = bin_copy[window_bank][window_bin];

  always_ff @(posedge clk) begin
    if (window_read) begin
      for (int b = 0; b < BANKS; b++) begin
        for (int c = 0; c < COPIES; c++) begin
          window_select[b][c] <= bin_valid[window_bank][window_bin] && window_bank == 1'(b)
              && window_copy == 1'(c);
        end
      end
    end
  end

  always_comb begin
    window_data = '0;
    for (int b = 0; b < BANKS; b++) begin
      for (int c = 0; c < COPIES; c++) begin
        window_data = window_data | ({RAM_W{window_select[b][c]}} & ram_rdata[b][c]);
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
