// Interrupt cause and mask registers
module abq_csr_irq (
    input logic clk,
    input logic rst_n,

    // Register access
    input  logic [abq_pkg::APB_ADDR_W-1:0] addr,
    input  logic [     abq_pkg::IRQ_W-1:0] wdata,
    input  logic [     abq_pkg::IRQ_W-1:0] wmask,
    input  logic                           write_commit,
    output logic [abq_pkg::APB_DATA_W-1:0] rdata,
    output logic                           hit,

    input  logic [abq_pkg::IRQ_W-1:0] cause_set,
    output logic [abq_pkg::IRQ_W-1:0] cause,
    output logic [abq_pkg::IRQ_W-1:0] mask,
    output logic                      irq
);
  import abq_pkg::*;

  logic [IRQ_W-1:0] cause_clear;

  always_comb begin
    rdata = '0;
    hit   = 1'b1;
    case (addr)
      REG_IRQ_CAUSE: rdata[IRQ_W-1:0] = cause;
      REG_IRQ_MASK: rdata[IRQ_W-1:0] = mask;
      default: hit = 1'b0;
    endcase
  end

  assign cause_clear = (write_commit && addr == REG_IRQ_CAUSE) ? (wdata & wmask) : '0;

  // A hardware set in the cycle of a clear wins, so no event is lost
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cause <= '0;
    end else begin
      cause <= (cause & ~cause_clear) | cause_set;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mask <= '0;
    end else if (write_commit && addr == REG_IRQ_MASK) begin
      mask <= (mask & ~wmask) | (wdata & wmask);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq <= 1'b0;
    end else begin
      irq <= |(cause & mask);
    end
  end

endmodule
