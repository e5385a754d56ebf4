// Histogram banks of the eight hypotheses. Pilot bins wait in a short queue
// and each takes a read and a write of every bank, so the banks sustain one
// pilot every two cycles. The sweep port clears a bank word per cycle, and
// the scan port reads one and may clear it in the same cycle, because the
// RAM returns the word it replaces.
module abq_acq_hist #(
    parameter int unsigned HYPOTHESES = 8,
    parameter int unsigned BINS       = 2048,
    parameter int unsigned COUNT_W    = 16,
    parameter int unsigned QUEUE      = 4,
    parameter int unsigned BIN_W      = $clog2(BINS)
) (
    input logic clk,
    input logic rst_n,

    // Pilot bins, one per hypothesis
    input logic                             flush,
    input logic                             update_enable,
    input logic                             bin_valid,
    input logic [HYPOTHESES-1:0][BIN_W-1:0] bin_set,

    // Clear sweep and scan
    input logic             sweep,
    input logic [BIN_W-1:0] sweep_addr,
    input logic             scan,
    input logic             scan_clear,
    input logic [BIN_W-1:0] scan_addr,

    output logic                               idle,
    output logic [HYPOTHESES-1:0][COUNT_W-1:0] counts
);

  localparam int unsigned QUEUE_W = $clog2(QUEUE);

  // Bin queue
  logic [HYPOTHESES-1:0][BIN_W-1:0] queue[QUEUE];
  logic [QUEUE_W-1:0] queue_head;
  logic [QUEUE_W-1:0] queue_tail;
  logic [QUEUE_W:0] queue_used;
  logic queue_push;
  logic queue_pop;
  logic queue_full;
  logic queue_empty;
  logic update_write;
  logic [HYPOTHESES-1:0][BIN_W-1:0] update_addr;

  assign queue_full = queue_used == (QUEUE_W + 1)'(QUEUE);
  assign queue_empty = queue_used == '0;
  assign queue_push = bin_valid && !queue_full;
  assign queue_pop = update_enable && !update_write && !queue_empty;
  assign idle = queue_empty && !update_write;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      queue_head <= '0;
      queue_tail <= '0;
      queue_used <= '0;
    end else begin
      if (queue_push) begin
        queue_tail <= queue_tail + 1'b1;
      end
      if (queue_pop) begin
        queue_head <= queue_head + 1'b1;
      end
      queue_used <= queue_used + (QUEUE_W + 1)'(queue_push) - (QUEUE_W + 1)'(queue_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (queue_push) begin
      queue[queue_tail] <= bin_set;
    end
    if (queue_pop) begin
      update_addr <= queue[queue_head];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      update_write <= 1'b0;
    end else begin
      update_write <= queue_pop;
    end
  end

  // Bank port: sweep, scan, then the update's write, then its read
  logic ram_en;
  logic ram_we;
  logic [HYPOTHESES-1:0][BIN_W-1:0] ram_addr;
  logic [HYPOTHESES-1:0][COUNT_W-1:0] ram_wdata;

  always_comb begin
    ram_en = 1'b0;
    ram_we = 1'b0;
    for (int h = 0; h < HYPOTHESES; h++) begin
      ram_addr[h]  = queue[queue_head][h];
      ram_wdata[h] = '0;
    end

    if (sweep) begin
      ram_en = 1'b1;
      ram_we = 1'b1;
      for (int h = 0; h < HYPOTHESES; h++) begin
        ram_addr[h] = sweep_addr;
      end
    end else if (scan) begin
      ram_en = 1'b1;
      ram_we = scan_clear;
      for (int h = 0; h < HYPOTHESES; h++) begin
        ram_addr[h] = scan_addr;
      end
    end else if (update_write) begin
      ram_en = 1'b1;
      ram_we = 1'b1;
      for (int h = 0; h < HYPOTHESES; h++) begin
        ram_addr[h]  = update_addr[h];
        ram_wdata[h] = &counts[h] ? counts[h] : counts[h] + 1'b1;
      end
    end else if (queue_pop) begin
      ram_en = 1'b1;
    end
  end

  for (genvar h = 0; h < HYPOTHESES; h++) begin : g_bank
    abq_ram_sp #(
        .DEPTH(BINS),
        .WIDTH(COUNT_W)
    ) u_ram (
        .clk  (clk),
        .en   (ram_en),
        .we   (ram_we),
        .addr (ram_addr[h]),
        .wdata(ram_wdata[h]),
        .rdata(counts[h])
    );
  end

endmodule
