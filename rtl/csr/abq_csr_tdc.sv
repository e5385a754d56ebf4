// Front-end, time-base and calibration registers
//
// Holds the input enables, dead time, preload, skews and calibration
// controls, the drop counters of the merge and the dead-time mask, and the
// table window. A TBL_DATA access goes to the calibration as one request and
// ends when the table acknowledges it. The calibration checks input, address
// and bank when it answers, and ADDR steps only after an accepted access. A
// SKEW write is refused unless its input is idle, so that one merge FIFO never
// holds events of two skews.
module abq_csr_tdc (
    input logic clk,
    input logic rst_n,

    // Register access
    input  logic [abq_pkg::APB_ADDR_W-1:0] addr,
    input  logic                           write,
    input  logic [abq_pkg::APB_DATA_W-1:0] wdata,
    input  logic [abq_pkg::APB_DATA_W-1:0] wmask,
    input  logic                           read_sample,
    input  logic                           write_commit,
    output logic [abq_pkg::APB_DATA_W-1:0] rdata,
    output logic                           hit,
    output logic                           error,

    // Table window
    output logic                        table_hit,
    input  logic                        table_start,
    output logic                        table_done,
    output logic                        table_error,
    output logic [abq_pkg::TABLE_W-1:0] table_rdata,

    input logic run,
    abq_tdc_ctl_if.csr tdc,
    abq_merge_ctl_if.csr merge
);
  import abq_pkg::*;

  localparam int unsigned COUNTER_W = 32;
  localparam logic [DEAD_TIME_W-1:0] DEAD_TIME_RESET = 8'd8;
  // Pilot B is off after reset, so a block without it calibrates as before
  localparam logic [NUM_INPUTS-1:0] CH_EN_RESET = NUM_INPUTS'((1 << PILOT_B_INPUT) - 1);
  localparam logic [CH_MASK_W-1:0] ALL_MASK = '1;
  localparam int unsigned CH_MASK_LSB = 4;
  localparam int unsigned ACTIVE_BANK_LSB = 16;
  localparam logic [4:0] HITS_LOG2_RESET = 5'd20;
  localparam logic [TABLE_ADDR_W-1:0] TABLE_LAST = TABLE_ADDR_W'(TABLE_DEPTH - 1);

  // Register fields
  logic [NUM_INPUTS-1:0] ch_en;
  logic [DEAD_TIME_W-1:0] dead_time;
  coarse_t preload;
  logic [COARSE_W-33:0] count_high;
  logic signed [NUM_INPUTS-1:0][SKEW_W-1:0] skew;
  logic cal_auto_swap;
  logic cal_bg_enable;
  logic [CH_MASK_W-1:0] cal_mask;
  logic [4:0] cal_hits_log2;
  logic [TABLE_ADDR_W-1:0] table_addr;
  logic table_bank;
  logic [INPUT_W-1:0] table_input;
  logic [NUM_INPUTS-1:0][COUNTER_W-1:0] overflow_count;
  logic [NUM_INPUTS-1:0][COUNTER_W-1:0] dead_time_count;
  logic [NUM_INPUTS-1:0] merge_pending;
  logic [NUM_INPUTS-1:0] idle;

  // Commands
  logic [APB_DATA_W-1:0] merged;
  logic [1:0] command;
  logic load_pulse;
  logic cal_start_pulse;
  logic cal_swap_pulse;
  logic counter_clear;
  logic table_waiting;
  logic table_request;
  logic table_write;
  logic [TABLE_W-1:0] table_wdata;
  logic read_only;
  logic skew_refused;

  // Read image and decode
  always_comb begin
    rdata = '0;
    hit = 1'b1;
    read_only = 1'b0;
    skew_refused = 1'b0;
    table_hit = 1'b0;
    case (addr)
      REG_CH_EN: rdata = APB_DATA_W'(ch_en);
      REG_DEAD_TIME: rdata = APB_DATA_W'(dead_time);
      REG_PRELOAD_LO: rdata = preload[31:0];
      REG_PRELOAD_HI: rdata = APB_DATA_W'(preload[COARSE_W-1:32]);
      REG_TB_CTRL: rdata = '0;
      REG_COUNT_LO: begin
        rdata = tdc.count[31:0];
        read_only = 1'b1;
      end
      REG_COUNT_HI: begin
        rdata = APB_DATA_W'(count_high);
        read_only = 1'b1;
      end
      REG_CNT_CTRL: rdata = '0;
      REG_CH_STAT: begin
        rdata = APB_DATA_W'(idle);
        read_only = 1'b1;
      end
      REG_CAL_CTRL: begin
        rdata[2] = cal_auto_swap;
        rdata[3] = cal_bg_enable;
        rdata[CH_MASK_LSB+:CH_MASK_W] = cal_mask;
        rdata[20:16] = cal_hits_log2;
      end
      REG_CAL_STAT: begin
        rdata[0] = tdc.cal_done;
        rdata[1] = tdc.cal_busy;
        rdata[2] = tdc.tables_ready;
        rdata[ACTIVE_BANK_LSB+:NUM_INPUTS] = tdc.active_bank;
        read_only = 1'b1;
      end
      REG_TBL_ADDR: begin
        rdata[7:0] = table_addr;
        rdata[8] = table_bank;
        rdata[15:12] = table_input;
      end
      REG_TBL_DATA: table_hit = 1'b1;
      default: hit = 1'b0;
    endcase

    for (int i = 0; i < NUM_INPUTS; i++) begin
      if (addr == REG_SKEW0 + APB_ADDR_W'(4 * i)) begin
        rdata = {{(APB_DATA_W - SKEW_W) {skew[i][SKEW_W-1]}}, skew[i]};
        hit = 1'b1;
        skew_refused = !idle[i];
      end
      if (addr == REG_OVF_COUNT0 + APB_ADDR_W'(4 * i)) begin
        rdata = overflow_count[i];
        hit = 1'b1;
        read_only = 1'b1;
      end
      if (addr == REG_DT_DROP0 + APB_ADDR_W'(4 * i)) begin
        rdata = dead_time_count[i];
        hit = 1'b1;
        read_only = 1'b1;
      end
      if (addr == REG_SPAN_TAPS0 + APB_ADDR_W'(4 * i)) begin
        rdata = APB_DATA_W'(tdc.span_taps[i]);
        hit = 1'b1;
        read_only = 1'b1;
      end
    end
  end

  assign error   = hit && write && (read_only || skew_refused);
  assign merged  = (rdata & ~wmask) | (wdata & wmask);
  assign command = wdata[1:0] & wmask[1:0];

  // Configuration
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ch_en <= CH_EN_RESET;
      dead_time <= DEAD_TIME_RESET;
      preload <= '0;
      skew <= '0;
      cal_auto_swap <= 1'b0;
      cal_bg_enable <= 1'b0;
      cal_mask <= ALL_MASK;
      cal_hits_log2 <= HITS_LOG2_RESET;
    end else if (write_commit) begin
      case (addr)
        REG_CH_EN: ch_en <= merged[NUM_INPUTS-1:0];
        REG_DEAD_TIME: dead_time <= merged[DEAD_TIME_W-1:0];
        REG_PRELOAD_LO: preload[31:0] <= merged;
        REG_PRELOAD_HI: preload[COARSE_W-1:32] <= merged[COARSE_W-33:0];
        REG_CAL_CTRL: begin
          cal_auto_swap <= merged[2];
          cal_bg_enable <= merged[3];
          cal_mask <= merged[CH_MASK_LSB+:CH_MASK_W];
          cal_hits_log2 <= merged[20:16];
        end
        default: ;
      endcase
      for (int i = 0; i < NUM_INPUTS; i++) begin
        if (addr == REG_SKEW0 + APB_ADDR_W'(4 * i)) begin
          skew[i] <= merged[SKEW_W-1:0];
        end
      end
    end
  end

  // Command pulses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_pulse <= 1'b0;
      cal_start_pulse <= 1'b0;
      cal_swap_pulse <= 1'b0;
    end else begin
      load_pulse <= write_commit && addr == REG_TB_CTRL && command[0];
      cal_start_pulse <= write_commit && addr == REG_CAL_CTRL && command[0];
      cal_swap_pulse <= write_commit && addr == REG_CAL_CTRL && command[1];
    end
  end

  // Input idle status
  //
  // The status is one cycle old when a SKEW write is decoded and the write
  // lands one cycle later. A hit taken in either of those two cycles reaches
  // the skew adder after the write, so every event of an input that is still
  // in the merge FIFO or the lookup has seen one skew. The calibration sends
  // its busy bits already registered, so we register only the merge's bits
  // and keep both one cycle old.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merge_pending <= '0;
    end else begin
      merge_pending <= merge.pending;
    end
  end

  assign idle = ~(tdc.input_busy | merge_pending);

  // Time-base high half, latched by a COUNT_LO read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_high <= '0;
    end else if (read_sample && addr == REG_COUNT_LO) begin
      count_high <= tdc.count[COARSE_W-1:32];
    end
  end

  // Drop counters
  assign counter_clear = write_commit && addr == REG_CNT_CTRL && command[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      overflow_count  <= '0;
      dead_time_count <= '0;
    end else begin
      for (int i = 0; i < NUM_INPUTS; i++) begin
        if (counter_clear) begin
          overflow_count[i] <= '0;
        end else if (merge.overflow[i] && overflow_count[i] != '1) begin
          overflow_count[i] <= overflow_count[i] + 1'b1;
        end

        if (counter_clear) begin
          dead_time_count[i] <= '0;
        end else if (tdc.dead_time_drop[i] && dead_time_count[i] != '1) begin
          dead_time_count[i] <= dead_time_count[i] + 1'b1;
        end
      end
    end
  end

  // Table window
  assign table_done  = table_waiting && tdc.table_ack;
  assign table_error = tdc.table_error;
  assign table_rdata = tdc.table_rdata;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_waiting <= 1'b0;
      table_request <= 1'b0;
    end else begin
      table_request <= table_start;
      if (table_start) begin
        table_waiting <= 1'b1;
      end else if (table_done) begin
        table_waiting <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (table_start) begin
      table_write <= write;
      table_wdata <= wdata[TABLE_W-1:0];
    end
  end

  // TBL_ADDR, stepped after every access the table accepts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_addr  <= '0;
      table_bank  <= 1'b0;
      table_input <= '0;
    end else if (write_commit && addr == REG_TBL_ADDR) begin
      table_addr  <= merged[7:0];
      table_bank  <= merged[8];
      table_input <= merged[15:12];
    end else if (table_done && !tdc.table_error) begin
      table_addr <= (table_addr == TABLE_LAST) ? '0 : table_addr + 1'b1;
    end
  end

  // Unit controls
  assign tdc.run = run;
  assign tdc.ch_en = ch_en;
  assign tdc.preload = preload;
  assign tdc.preload_load = load_pulse;
  assign tdc.skew = skew;
  assign tdc.dead_time = dead_time;
  assign tdc.cal_start = cal_start_pulse;
  assign tdc.cal_swap = cal_swap_pulse;
  assign tdc.cal_auto_swap = cal_auto_swap;
  assign tdc.cal_bg_enable = cal_bg_enable;
  // The top bit of CH_MASK selects both pilots, pilot B only while enabled
  assign tdc.cal_mask = {cal_mask[PILOT_INPUT] && ch_en[PILOT_B_INPUT], cal_mask};
  assign tdc.cal_hits_log2 = cal_hits_log2;
  assign tdc.table_request = table_request;
  assign tdc.table_write = table_write;
  assign tdc.table_input = table_input;
  assign tdc.table_bank = table_bank;
  assign tdc.table_addr = table_addr;
  assign tdc.table_wdata = table_wdata;

endmodule
