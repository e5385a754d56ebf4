// Stats registers and the residual-histogram window
//
// The counters read the stats unit's snapshot registers directly. A
// RESID_DATA read sends one request to the stats unit and holds PREADY low
// until it answers, then steps the bin of RESID_ADDR (255 wraps to 0 within
// the same input).
module abq_csr_stats (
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

    // Residual window
    output logic                           resid_hit,
    input  logic                           resid_start,
    output logic                           resid_done,
    output logic [abq_pkg::APB_DATA_W-1:0] resid_rdata,

    abq_stats_ctl_if.csr stats
);
  import abq_pkg::*;

  localparam int unsigned BIN_W = 8;
  localparam int unsigned RESID_INPUT_LSB = 8;

  logic [BIN_W-1:0] resid_bin;
  logic [DATA_INPUT_W-1:0] resid_input;
  // RESID_ADDR is the only stored field, in the low 11 bits of the word
  /* verilator lint_off UNUSEDSIGNAL */
  logic [APB_DATA_W-1:0] merged;
  /* verilator lint_on UNUSEDSIGNAL */
  logic read_only;
  logic snapshot_pulse;
  logic resid_waiting;
  logic resid_request;

  // Read image and decode
  always_comb begin
    rdata = '0;
    hit = 1'b1;
    read_only = 1'b1;
    resid_hit = 1'b0;
    case (addr)
      REG_STATS_CTRL: read_only = 1'b0;
      REG_STATS_SLIPS: rdata = stats.slips;
      REG_STATS_LOCK_LOSS: rdata = stats.lock_losses;
      REG_STATS_HIST_DROP: rdata = stats.hist_drops;
      REG_RESID_ADDR: begin
        rdata[RESID_INPUT_LSB+:DATA_INPUT_W] = resid_input;
        rdata[BIN_W-1:0] = resid_bin;
        read_only = 1'b0;
      end
      REG_RESID_DATA: resid_hit = !write;
      default: hit = 1'b0;
    endcase

    for (int i = 0; i < NUM_DATA_INPUTS; i++) begin
      if (addr == REG_STATS_COUNT0 + APB_ADDR_W'(4 * i)) begin
        rdata = stats.count[i];
        hit   = 1'b1;
      end
      if (addr == REG_STATS_GATED0 + APB_ADDR_W'(4 * i)) begin
        rdata = stats.gated[i];
        hit   = 1'b1;
      end
    end
    for (int p = 0; p < NUM_PILOTS; p++) begin
      if (addr == REG_STATS_PILOT0 + APB_ADDR_W'(4 * p)) begin
        rdata = stats.pilots[p];
        hit   = 1'b1;
      end
    end
  end

  assign error  = hit && write && read_only;
  assign merged = (rdata & ~wmask) | (wdata & wmask);

  // SNAPSHOT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snapshot_pulse <= 1'b0;
    end else begin
      snapshot_pulse <= write_commit && addr == REG_STATS_CTRL && wdata[0] && wmask[0];
    end
  end

  // Window: one request per RESID_DATA read
  assign resid_done  = resid_waiting && stats.resid_ack;
  assign resid_rdata = stats.resid_rdata;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resid_waiting <= 1'b0;
      resid_request <= 1'b0;
    end else begin
      resid_request <= resid_start;
      if (resid_start) begin
        resid_waiting <= 1'b1;
      end else if (resid_done) begin
        resid_waiting <= 1'b0;
      end
    end
  end

  // RESID_ADDR, stepped after every answered read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resid_bin   <= '0;
      resid_input <= '0;
    end else if (write_commit && addr == REG_RESID_ADDR) begin
      resid_bin   <= merged[BIN_W-1:0];
      resid_input <= merged[RESID_INPUT_LSB+:DATA_INPUT_W];
    end else if (resid_done) begin
      resid_bin <= resid_bin + 1'b1;
    end
  end

  // Unit controls
  assign stats.snapshot = snapshot_pulse;
  assign stats.resid_request = resid_request;
  assign stats.resid_input = resid_input;
  assign stats.resid_bin = resid_bin;

endmodule
