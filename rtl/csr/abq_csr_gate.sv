// Gate generator registers
//
// The settings go to the gate generator as written, and the unit shadows
// them per pilot period itself. The counts are the unit's snapshot registers.
module abq_csr_gate (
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

    abq_gate_ctl_if.csr gate
);
  import abq_pkg::*;

  // GATE_CTRL fields
  localparam int unsigned ENABLE_BIT = 0;
  localparam int unsigned PITCH_LSB = 4;
  localparam int unsigned OFFSET_LSB = 8;
  localparam int unsigned MASK_LSB = 16;

  localparam logic [GATE_PITCH_W-1:0] PITCH_LOG2_RESET = GATE_PITCH_W'(4);
  localparam logic [NUM_DATA_INPUTS-1:0] ALL_INPUTS = '1;

  // Register fields
  logic enable;
  logic [GATE_PITCH_W-1:0] pitch_log2;
  logic [GATE_OFFSET_W-1:0] offset;
  logic [NUM_DATA_INPUTS-1:0] input_mask;
  logic [GATE_HOLDOFF_W-1:0] holdoff;
  logic [GATE_GAP_W-1:0] min_gap;
  logic [NUM_DATA_INPUTS-1:0][GATE_DELAY_W-1:0] delay;
  logic [NUM_DATA_INPUTS-1:0][GATE_WIDTH_W-1:0] width;

  // The fields leave bits 31:24 and 3:1 of the word unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic [APB_DATA_W-1:0] merged;
  /* verilator lint_on UNUSEDSIGNAL */
  logic read_only;

  // Read image and decode
  always_comb begin
    rdata = '0;
    hit = 1'b1;
    read_only = 1'b0;
    case (addr)
      REG_GATE_CTRL: begin
        rdata[ENABLE_BIT] = enable;
        rdata[PITCH_LSB+:GATE_PITCH_W] = pitch_log2;
        rdata[OFFSET_LSB+:GATE_OFFSET_W] = offset;
        rdata[MASK_LSB+:NUM_DATA_INPUTS] = input_mask;
      end
      REG_GATE_STAT: begin
        rdata[0]  = gate.running;
        rdata[1]  = gate.waiting;
        read_only = 1'b1;
      end
      REG_GATE_HOLDOFF: rdata[GATE_HOLDOFF_W-1:0] = holdoff;
      REG_GATE_MIN_GAP: rdata[GATE_GAP_W-1:0] = min_gap;
      default: hit = 1'b0;
    endcase

    for (int i = 0; i < NUM_DATA_INPUTS; i++) begin
      if (addr == REG_GATE_DELAY0 + APB_ADDR_W'(4 * i)) begin
        rdata = {{(APB_DATA_W - GATE_DELAY_W) {delay[i][GATE_DELAY_W-1]}}, delay[i]};
        hit   = 1'b1;
      end
      if (addr == REG_GATE_WIDTH0 + APB_ADDR_W'(4 * i)) begin
        rdata = APB_DATA_W'(width[i]);
        hit   = 1'b1;
      end
      if (addr == REG_GATE_GATES0 + APB_ADDR_W'(4 * i)) begin
        rdata = APB_DATA_W'(gate.gates[i]);
        hit = 1'b1;
        read_only = 1'b1;
      end
      if (addr == REG_GATE_HELD0 + APB_ADDR_W'(4 * i)) begin
        rdata = APB_DATA_W'(gate.held[i]);
        hit = 1'b1;
        read_only = 1'b1;
      end
      if (addr == REG_GATE_LATE0 + APB_ADDR_W'(4 * i)) begin
        rdata = APB_DATA_W'(gate.late[i]);
        hit = 1'b1;
        read_only = 1'b1;
      end
      if (addr == REG_GATE_SKIPPED0 + APB_ADDR_W'(4 * i)) begin
        rdata = APB_DATA_W'(gate.skipped[i]);
        hit = 1'b1;
        read_only = 1'b1;
      end
    end
  end

  assign error  = hit && write && read_only;
  assign merged = (rdata & ~wmask) | (wdata & wmask);

  // Settings
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable <= 1'b0;
      pitch_log2 <= PITCH_LOG2_RESET;
      offset <= '0;
      input_mask <= ALL_INPUTS;
      holdoff <= '0;
      min_gap <= '0;
      delay <= '0;
      width <= '0;
    end else if (write_commit) begin
      case (addr)
        REG_GATE_CTRL: begin
          enable <= merged[ENABLE_BIT];
          pitch_log2 <= merged[PITCH_LSB+:GATE_PITCH_W];
          offset <= merged[OFFSET_LSB+:GATE_OFFSET_W];
          input_mask <= merged[MASK_LSB+:NUM_DATA_INPUTS];
        end
        REG_GATE_HOLDOFF: holdoff <= merged[GATE_HOLDOFF_W-1:0];
        REG_GATE_MIN_GAP: min_gap <= merged[GATE_GAP_W-1:0];
        default: ;
      endcase
      for (int i = 0; i < NUM_DATA_INPUTS; i++) begin
        if (addr == REG_GATE_DELAY0 + APB_ADDR_W'(4 * i)) begin
          delay[i] <= merged[GATE_DELAY_W-1:0];
        end
        if (addr == REG_GATE_WIDTH0 + APB_ADDR_W'(4 * i)) begin
          width[i] <= merged[GATE_WIDTH_W-1:0];
        end
      end
    end
  end

  // Unit controls
  assign gate.enable = enable;
  assign gate.pitch_log2 = pitch_log2;
  assign gate.offset = offset;
  assign gate.mask = input_mask;
  assign gate.holdoff = holdoff;
  assign gate.min_gap = min_gap;
  assign gate.delay = delay;
  assign gate.width = width;

endmodule
