// Single-port RAM wrapper
//
// One access per cycle, enabled by en. A read returns its word in the next
// cycle, and rdata holds while en is low. A write is read-first: rdata shows
// the word as it was before the write. Arrays up to 4,096 bits are flops.
// Larger shapes go into the smallest platform macro at least as deep and as
// wide (192 x 24 into 256 x 32, say), and a shape that no macro holds stops
// elaboration.
module abq_ram_sp #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 16
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  localparam int unsigned BITS = DEPTH * WIDTH;
  localparam int unsigned FLOP_LIMIT = 4096;

  if (BITS <= FLOP_LIMIT) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end
        rdata <= mem[addr];
      end
    end

  end else begin : g_macro
    // The smallest macro that holds the shape; its bits above WIDTH are spare
    localparam int unsigned MACRO_AW = DEPTH <= 256 ? 8 : 11;
    localparam int unsigned MACRO_W = DEPTH > 256 ? 39 : WIDTH <= 32 ? 32 : WIDTH <= 128 ? 128 : 256;

    logic [MACRO_AW-1:0] macro_addr;
    logic [ MACRO_W-1:0] macro_wdata;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [ MACRO_W-1:0] macro_rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    assign macro_addr = MACRO_AW'(addr);
    assign macro_wdata = MACRO_W'(wdata);
    assign rdata = macro_rdata[WIDTH-1:0];

    if (DEPTH <= 256 && WIDTH <= 32) begin : g_256x32
      fakeram7_256x32 u_macro (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(macro_addr),
          .wd_in  (macro_wdata),
          .rd_out (macro_rdata)
      );
    end else if (DEPTH <= 256 && WIDTH <= 128) begin : g_256x128
      fakeram_256x128 u_macro (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(macro_addr),
          .wd_in  (macro_wdata),
          .rd_out (macro_rdata)
      );
    end else if (DEPTH <= 256 && WIDTH <= 256) begin : g_256x256
      fakeram7_256x256 u_macro (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(macro_addr),
          .wd_in  (macro_wdata),
          .rd_out (macro_rdata)
      );
    end else if (DEPTH <= 2048 && WIDTH <= 39) begin : g_2048x39
      fakeram7_2048x39 u_macro (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(macro_addr),
          .wd_in  (macro_wdata),
          .rd_out (macro_rdata)
      );
    end else begin : g_no_macro
      $error("abq_ram_sp: no macro for %0d x %0d", DEPTH, WIDTH);
    end
  end

endmodule
