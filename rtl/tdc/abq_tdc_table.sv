// Two table banks of one input and the bank each event reads.
// An event reads the active bank only, and the bank it read is registered with
// the read and picks the entry in the next cycle, so a swap between the two
// never mixes the banks. The build writes the shadow bank of the moment, and
// the register window is refused the active one before it gets here.
module abq_tdc_table #(
    parameter int unsigned DEPTH = abq_pkg::TABLE_DEPTH
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             swap,
    output logic                             active_bank,
    // Writes
    input  logic                             fill_write,
    input  logic [abq_pkg::TABLE_ADDR_W-1:0] fill_addr,
    input  logic [     abq_pkg::TABLE_W-1:0] fill_data,
    input  logic                             build_write,
    input  logic [abq_pkg::TABLE_ADDR_W-1:0] build_addr,
    input  logic [     abq_pkg::TABLE_W-1:0] build_data,
    input  logic                             window_bank0_write,
    input  logic                             window_bank1_write,
    input  logic                             window_bank0_read,
    input  logic                             window_bank1_read,
    input  logic [abq_pkg::TABLE_ADDR_W-1:0] window_addr,
    input  logic [     abq_pkg::TABLE_W-1:0] window_wdata,
    // Lookup
    input  logic                             event_valid,
    input  logic [abq_pkg::TABLE_ADDR_W-1:0] event_addr,
    output logic                             entry_bank,
    output logic [     abq_pkg::TABLE_W-1:0] entry,
    // Bank ports, for the window and the checks
    output logic                             bank0_write,
    output logic                             bank1_write,
    output logic                             bank0_read,
    output logic                             bank1_read,
    output logic                             lookup_bank0_read,
    output logic                             lookup_bank1_read,
    output logic [abq_pkg::TABLE_ADDR_W-1:0] write_addr,
    output logic [abq_pkg::TABLE_ADDR_W-1:0] read_addr,
    output logic [     abq_pkg::TABLE_W-1:0] bank0_rdata,
    output logic [     abq_pkg::TABLE_W-1:0] bank1_rdata
);
  import abq_pkg::*;

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic [TABLE_W-1:0] write_data;

  // Active bank
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_bank <= 1'b0;
    end else if (swap) begin
      active_bank <= !active_bank;
    end
  end

  // Write port. The fill and the window never overlap, because the window
  // waits for the fill, and the build and the window never write one bank
  // together, because the window refuses the bank being built.
  always_comb begin
    if (fill_write) begin
      write_addr = fill_addr;
      write_data = fill_data;
    end else if (build_write) begin
      write_addr = build_addr;
      write_data = build_data;
    end else begin
      write_addr = window_addr;
      write_data = window_wdata;
    end
  end

  assign bank0_write = fill_write || (build_write && active_bank) || window_bank0_write;
  assign bank1_write = fill_write || (build_write && !active_bank) || window_bank1_write;

  // Read port, the event first
  assign lookup_bank0_read = event_valid && !active_bank;
  assign lookup_bank1_read = event_valid && active_bank;
  assign bank0_read = lookup_bank0_read || window_bank0_read;
  assign bank1_read = lookup_bank1_read || window_bank1_read;
  assign read_addr = event_valid ? event_addr : window_addr;

  abq_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(TABLE_W)
  ) u_bank0 (
      .clk  (clk),
      .we   (bank0_write),
      .waddr(ADDR_W'(write_addr)),
      .wdata(write_data),
      .re   (bank0_read),
      .raddr(ADDR_W'(read_addr)),
      .rdata(bank0_rdata)
  );

  abq_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(TABLE_W)
  ) u_bank1 (
      .clk  (clk),
      .we   (bank1_write),
      .waddr(ADDR_W'(write_addr)),
      .wdata(write_data),
      .re   (bank1_read),
      .raddr(ADDR_W'(read_addr)),
      .rdata(bank1_rdata)
  );

  // Entry of the bank that was read
  always_ff @(posedge clk) begin
    if (event_valid) begin
      entry_bank <= active_bank;
    end
  end

  assign entry = entry_bank ? bank1_rdata : bank0_rdata;

endmodule
