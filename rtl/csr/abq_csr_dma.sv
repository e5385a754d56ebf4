// Record DMA and host ring registers
//
// The ring geometry, the writeback address and WB_EN may change only while
// RUN = 0 and the DMA is idle. A write at any other time gets PSLVERR and
// leaves them as they were. RING_RD is taken at any time and announced to
// the DMA with a one-cycle pulse, and so is a write of 1 to DMA_ERR.ERROR.
// The DMA takes RUN from the record path, not from here.
module abq_csr_dma (
    input logic clk,
    input logic rst_n,

    // Register access
    input  logic [abq_pkg::APB_ADDR_W-1:0] addr,
    input  logic                           write,
    input  logic [abq_pkg::APB_DATA_W-1:0] wdata,
    input  logic [abq_pkg::APB_DATA_W-1:0] wmask,
    input  logic                           write_commit,
    output logic [abq_pkg::APB_DATA_W-1:0] rdata,
    output logic                           hit,
    output logic                           error,

    input logic run,
    input logic idle,
    abq_dma_ctl_if.csr dma
);
  import abq_pkg::*;

  localparam int unsigned BLOCK_LSB = 8;
  localparam int unsigned ENTRY_LSB = 3;
  localparam int unsigned ADDR_HIGH_W = AXI_ADDR_W - 32;
  localparam logic [15:0] IRQ_COUNT_RESET = 16'd64;
  localparam logic [23:0] IRQ_TIMEOUT_RESET = 24'd3840;

  // Register fields
  logic [31:BLOCK_LSB] ring_base_low;
  logic [ADDR_HIGH_W-1:0] ring_base_high;
  logic [31:BLOCK_LSB] ring_size;
  logic [31:ENTRY_LSB] ring_rd;
  logic [31:ENTRY_LSB] wb_addr_low;
  logic [ADDR_HIGH_W-1:0] wb_addr_high;
  logic wb_enable;
  logic [15:0] irq_count;
  logic [23:0] irq_timeout;

  logic [APB_DATA_W-1:0] merged;
  logic command;
  logic read_only;
  logic guarded;
  logic error_clear_pulse;

  // Read image and decode
  always_comb begin
    rdata = '0;
    hit = 1'b1;
    read_only = 1'b0;
    guarded = 1'b0;
    case (addr)
      REG_RING_BASE_LO: begin
        rdata[31:BLOCK_LSB] = ring_base_low;
        guarded = 1'b1;
      end
      REG_RING_BASE_HI: begin
        rdata[ADDR_HIGH_W-1:0] = ring_base_high;
        guarded = 1'b1;
      end
      REG_RING_SIZE: begin
        rdata[31:BLOCK_LSB] = ring_size;
        guarded = 1'b1;
      end
      REG_RING_RD: rdata[31:ENTRY_LSB] = ring_rd;
      REG_RING_WR: begin
        rdata[31:ENTRY_LSB] = dma.ring_wr[31:ENTRY_LSB];
        read_only = 1'b1;
      end
      REG_WB_ADDR_LO: begin
        rdata[31:ENTRY_LSB] = wb_addr_low;
        guarded = 1'b1;
      end
      REG_WB_ADDR_HI: begin
        rdata[ADDR_HIGH_W-1:0] = wb_addr_high;
        guarded = 1'b1;
      end
      REG_DMA_CTRL: begin
        rdata[0] = wb_enable;
        guarded  = 1'b1;
      end
      REG_IRQ_COUNT: rdata[15:0] = irq_count;
      REG_IRQ_TIMEOUT: rdata[23:0] = irq_timeout;
      REG_DMA_ERR: begin
        rdata[0]   = dma.error;
        rdata[2:1] = dma.error_resp;
      end
      REG_ERR_ADDR_LO: begin
        rdata = dma.error_addr[31:0];
        read_only = 1'b1;
      end
      REG_ERR_ADDR_HI: begin
        rdata[ADDR_HIGH_W-1:0] = dma.error_addr[AXI_ADDR_W-1:32];
        read_only = 1'b1;
      end
      REG_DROP_RING: begin
        rdata = dma.drop_ring;
        read_only = 1'b1;
      end
      REG_DROP_BUFFER: begin
        rdata = dma.drop_buffer;
        read_only = 1'b1;
      end
      REG_DROP_BUS: begin
        rdata = dma.drop_bus;
        read_only = 1'b1;
      end
      REG_DMA_STAT: begin
        rdata[0]   = idle;
        rdata[1]   = dma.error;
        rdata[8:4] = dma.bursts_outstanding;
        read_only  = 1'b1;
      end
      default: hit = 1'b0;
    endcase
  end

  assign error   = hit && write && (read_only || (guarded && (run || !idle)));
  assign merged  = (rdata & ~wmask) | (wdata & wmask);
  assign command = wdata[0] && wmask[0];

  // Configuration
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_base_low <= '0;
      ring_base_high <= '0;
      ring_size <= '0;
      ring_rd <= '0;
      wb_addr_low <= '0;
      wb_addr_high <= '0;
      wb_enable <= 1'b0;
      irq_count <= IRQ_COUNT_RESET;
      irq_timeout <= IRQ_TIMEOUT_RESET;
    end else if (write_commit) begin
      case (addr)
        REG_RING_BASE_LO: ring_base_low <= merged[31:BLOCK_LSB];
        REG_RING_BASE_HI: ring_base_high <= merged[ADDR_HIGH_W-1:0];
        REG_RING_SIZE: ring_size <= merged[31:BLOCK_LSB];
        REG_RING_RD: ring_rd <= merged[31:ENTRY_LSB];
        REG_WB_ADDR_LO: wb_addr_low <= merged[31:ENTRY_LSB];
        REG_WB_ADDR_HI: wb_addr_high <= merged[ADDR_HIGH_W-1:0];
        REG_DMA_CTRL: wb_enable <= merged[0];
        REG_IRQ_COUNT: irq_count <= merged[15:0];
        REG_IRQ_TIMEOUT: irq_timeout <= merged[23:0];
        default: ;
      endcase
    end
  end

  // Command pulses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_clear_pulse <= 1'b0;
    end else begin
      error_clear_pulse <= write_commit && addr == REG_DMA_ERR && command;
    end
  end

  // Unit controls
  assign dma.ring_base = {ring_base_high, ring_base_low, BLOCK_LSB'(0)};
  assign dma.ring_size = {ring_size, BLOCK_LSB'(0)};
  assign dma.ring_rd = {ring_rd, ENTRY_LSB'(0)};
  assign dma.wb_enable = wb_enable;
  assign dma.wb_addr = {wb_addr_high, wb_addr_low, ENTRY_LSB'(0)};
  assign dma.irq_count = irq_count;
  assign dma.irq_timeout = irq_timeout;
  assign dma.error_clear = error_clear_pulse;

endmodule
