// Two-port RAM wrapper, one read port and one write port
//
// A read enabled by re returns its word in the next cycle, and rdata holds
// while re is low. A read of the address written in the same cycle returns
// the old word. In flops, a read past DEPTH returns zero. Arrays up to 4,096 bits are flops. Larger shapes go into the
// 128 x 64 register-file macro. A deep narrow array is folded into lanes of
// the wide word, selected by the upper address bits (384 x 13 takes three
// lanes), and the macro's bit mask writes one lane alone.
module abq_ram_1r1w #(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned WIDTH = 16
) (
    input  logic                     clk,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] waddr,
    input  logic [        WIDTH-1:0] wdata,
    input  logic                     re,
    input  logic [$clog2(DEPTH)-1:0] raddr,
    output logic [        WIDTH-1:0] rdata
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned BITS = DEPTH * WIDTH;
  localparam int unsigned FLOP_LIMIT = 4096;

  // The smaller register files of the platform hold no more than 4,096 bits,
  // so they never take a shape above the flop limit.
  localparam int unsigned MACRO_DEPTH = 128;
  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned MACRO_ADDR_W = 7;
  localparam int unsigned FOLD = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;

  if (BITS <= FLOP_LIMIT && DEPTH == (1 << ADDR_W)) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (we) begin
        mem[waddr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (re) begin
        rdata <= mem[raddr];
      end
    end

  end else if (BITS <= FLOP_LIMIT) begin : g_flops_split
    // A depth that is not a power of two is held as a power-of-two lower
    // part and the words above it, so that no read indexes past the end of an
    // array. An address past the last word reads zero and writes nothing.
    localparam int unsigned LOW_ADDR_W = ADDR_W - 1;
    localparam int unsigned LOW_DEPTH = 1 << LOW_ADDR_W;
    localparam int unsigned HIGH_DEPTH = DEPTH - LOW_DEPTH;
    localparam int unsigned HIGH_ADDR_W = (HIGH_DEPTH > 1) ? $clog2(HIGH_DEPTH) : 1;

    logic [WIDTH-1:0] low_mem[LOW_DEPTH];
    logic [WIDTH-1:0] high_mem[HIGH_DEPTH];
    logic write_high;
    logic write_high_ok;
    logic read_high;
    logic read_high_ok;

    assign write_high = waddr[ADDR_W-1];
    assign write_high_ok = waddr[LOW_ADDR_W-1:0] < LOW_ADDR_W'(HIGH_DEPTH);
    assign read_high = raddr[ADDR_W-1];
    assign read_high_ok = raddr[LOW_ADDR_W-1:0] < LOW_ADDR_W'(HIGH_DEPTH);

    always_ff @(posedge clk) begin
      if (we && !write_high) begin
        low_mem[waddr[LOW_ADDR_W-1:0]] <= wdata;
      end
      if (we && write_high && write_high_ok) begin
        high_mem[waddr[HIGH_ADDR_W-1:0]] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (re) begin
        if (!read_high) begin
          rdata <= low_mem[raddr[LOW_ADDR_W-1:0]];
        end else if (read_high_ok) begin
          rdata <= high_mem[raddr[HIGH_ADDR_W-1:0]];
        end else begin
          rdata <= '0;
        end
      end
    end

  end else if (FOLD * WIDTH <= MACRO_WIDTH) begin : g_128x64
    logic [MACRO_ADDR_W-1:0] macro_waddr;
    logic [MACRO_ADDR_W-1:0] macro_raddr;
    logic [ MACRO_WIDTH-1:0] macro_wdata;
    logic [ MACRO_WIDTH-1:0] macro_wmask;
    // Macro bits above WIDTH are spare
    /* verilator lint_off UNUSEDSIGNAL */
    logic [ MACRO_WIDTH-1:0] macro_rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    // Lane split
    if (FOLD == 1) begin : g_flat
      assign macro_waddr = MACRO_ADDR_W'(waddr);
      assign macro_raddr = MACRO_ADDR_W'(raddr);
      assign macro_wdata = MACRO_WIDTH'(wdata);
      assign macro_wmask = MACRO_WIDTH'({WIDTH{1'b1}});
      assign rdata = macro_rdata[WIDTH-1:0];

    end else begin : g_fold
      localparam int unsigned LANE_W = ADDR_W - MACRO_ADDR_W;

      logic [LANE_W-1:0] write_lane;
      logic [LANE_W-1:0] read_lane;
      logic [LANE_W-1:0] read_lane_q;

      assign macro_waddr = waddr[MACRO_ADDR_W-1:0];
      assign macro_raddr = raddr[MACRO_ADDR_W-1:0];
      assign write_lane  = waddr[ADDR_W-1:MACRO_ADDR_W];
      assign read_lane   = raddr[ADDR_W-1:MACRO_ADDR_W];

      always_comb begin
        macro_wdata = '0;
        macro_wmask = '0;
        for (int lane = 0; lane < FOLD; lane++) begin
          macro_wdata[lane*WIDTH+:WIDTH] = wdata;
          macro_wmask[lane*WIDTH+:WIDTH] = {WIDTH{write_lane == LANE_W'(lane)}};
        end
      end

      always_ff @(posedge clk) begin
        if (re) begin
          read_lane_q <= read_lane;
        end
      end

      always_comb begin
        rdata = macro_rdata[WIDTH-1:0];
        for (int lane = 1; lane < FOLD; lane++) begin
          if (read_lane_q == LANE_W'(lane)) begin
            rdata = macro_rdata[lane*WIDTH+:WIDTH];
          end
        end
      end
    end

    fakeregfile_128x64 u_macro (
        .wclk     (clk),
        .wen_in   (we),
        .waddr_in (macro_waddr),
        .wdata_in (macro_wdata),
        .wmask_in (macro_wmask),
        .rclk     (clk),
        .ren_in   (re),
        .raddr_in (macro_raddr),
        .rdata_out(macro_rdata)
    );

  end else begin : g_no_macro
    $error("abq_ram_1r1w: no macro for %0d x %0d", DEPTH, WIDTH);
  end

endmodule
