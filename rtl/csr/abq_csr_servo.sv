// Acquisition and servo registers
module abq_csr_servo (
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

    abq_servo_ctl_if.csr servo
);
  import abq_pkg::*;

  localparam int unsigned TEMPLATE_WORDS = 4;

  // Reset values
  localparam logic [9:0] PERIOD_SLOTS_RESET = 10'd256;
  localparam logic [7:0] SPAN_PPM_RESET = 8'd25;
  localparam logic [7:0] DWELL_US_RESET = 8'd100;
  localparam logic [7:0] ACQ_RATIO_RESET = 8'h30;
  localparam logic [15:0] ACQ_MIN_PEAK_RESET = 16'd16;
  localparam logic [15:0] BW_HZ_RESET = 16'd1000;
  localparam logic [15:0] HOLDOVER_PILOTS_RESET = 16'd4096;
  localparam logic [4:0] DCO_SHIFT_RESET = 5'd8;
  localparam logic [7:0] LOCK_N_RESET = 8'd64;
  localparam logic [7:0] SETTLE_LIMIT_RESET = 8'd12;
  localparam logic [15:0] LOCK_WIN_RESET = 16'd236;
  localparam logic [15:0] PHOTON_COUNT_RESET = 16'd1024;
  localparam logic [7:0] PHOTON_SHIFT_RESET = 8'd10;
  localparam logic [SWITCH_MISSES_W-1:0] SWITCH_MISSES_RESET = SWITCH_MISSES_W'(4);
  localparam logic [QUALIFY_N_W-1:0] QUALIFY_N_RESET = QUALIFY_N_W'(256);
  localparam logic [AVG_LOG2_W-1:0] AVG_LOG2_RESET = AVG_LOG2_W'(8);

  // PILOT_SEL and PILOT_STAT bits
  localparam int unsigned SEL_SELECT = 0;
  localparam int unsigned SEL_PROTECT = 1;
  localparam int unsigned SEL_AUTO = 2;
  localparam int unsigned SEL_SWITCH = 3;
  localparam int unsigned STAT_ACTIVE = 0;
  localparam int unsigned STAT_STANDBY_LSB = 1;
  localparam int unsigned STAT_REFUSED = 4;

  // Pilot pulse of about 150 ps in 50 ps bins on a negative floor, so
  // acquisition passes from reset
  localparam logic [TEMPLATE_WORDS-1:0][APB_DATA_W-1:0] TEMPLATE_RESET = {
    32'hF4F4_F4F4, 32'hF404_2040, 32'h2004_F4F4, 32'hF4F4_F4F4
  };

  // Register fields
  logic [9:0] period_slots;
  logic [7:0] span_ppm;
  logic [7:0] dwell_us;
  logic [7:0] acq_ratio;
  logic [15:0] acq_min_peak;
  logic [TEMPLATE_WORDS-1:0][APB_DATA_W-1:0] template_word;
  logic [15:0] bw_hz;
  logic [15:0] holdover_pilots;
  logic closed_loop;
  logic [4:0] dco_shift;
  logic [PERIOD_W-1:0] slot_period;
  logic [7:0] lock_n;
  logic [7:0] settle_limit;
  logic [15:0] lock_win;
  logic [15:0] photon_count;
  logic [7:0] photon_shift;
  logic pilot_select;
  logic protect;
  logic auto_switch;
  logic [SWITCH_MISSES_W-1:0] switch_misses;
  logic [QUALIFY_N_W-1:0] qualify_n;
  logic [AVG_LOG2_W-1:0] avg_log2;
  logic switch_refused;

  logic [APB_DATA_W-1:0] merged;
  logic [1:0] command;
  logic read_only;
  logic acq_start_pulse;
  logic acq_abort_pulse;
  logic restart_pulse;
  logic switch_write;
  logic switch_written;
  logic refused_clear;

  // Read image and decode
  always_comb begin
    rdata = '0;
    hit = 1'b1;
    read_only = 1'b0;
    case (addr)
      REG_PILOT_CFG: begin
        rdata[9:0]   = period_slots;
        rdata[23:16] = span_ppm;
        rdata[31:24] = dwell_us;
      end
      REG_ACQ_CTRL: rdata = '0;
      REG_ACQ_STAT: begin
        rdata[0]   = servo.acq_busy;
        rdata[1]   = servo.acq_done;
        rdata[2]   = servo.acq_fail;
        rdata[6:4] = servo.acq_pass;
        read_only  = 1'b1;
      end
      REG_ACQ_TEST: begin
        rdata[7:0]   = acq_ratio;
        rdata[31:16] = acq_min_peak;
      end
      REG_ACQ_FREQ: begin
        rdata = servo.acq_freq_ppb;
        read_only = 1'b1;
      end
      REG_ACQ_PHASE: begin
        rdata = servo.acq_phase;
        read_only = 1'b1;
      end
      REG_SERVO_CFG: begin
        rdata[15:0]  = bw_hz;
        rdata[31:16] = holdover_pilots;
      end
      REG_SERVO_CTRL: begin
        rdata[0] = closed_loop;
        rdata[12:8] = dco_shift;
      end
      REG_SLOT_PERIOD: rdata = slot_period;
      REG_LOCK_CFG: begin
        rdata[7:0]   = lock_n;
        rdata[15:8]  = settle_limit;
        rdata[31:16] = lock_win;
      end
      REG_LOCK_STAT: begin
        rdata[0]   = servo.locked;
        rdata[3:1] = servo.state;
        read_only  = 1'b1;
      end
      REG_LOCK_FREQ: begin
        rdata = servo.freq_ppb;
        read_only = 1'b1;
      end
      REG_LOCK_PHASE: begin
        rdata = servo.phase_fs;
        read_only = 1'b1;
      end
      REG_DCO_WORD: begin
        rdata = {{(APB_DATA_W - DCO_W) {servo.dco_word[DCO_W-1]}}, servo.dco_word};
        read_only = 1'b1;
      end
      REG_PILOT_MISS: begin
        rdata = servo.miss_count;
        read_only = 1'b1;
      end
      REG_PILOT_OUTLIER: begin
        rdata = servo.outlier_count;
        read_only = 1'b1;
      end
      REG_LOCK_LOSS: begin
        rdata = servo.lock_loss_count;
        read_only = 1'b1;
      end
      REG_PHOTON_CFG: begin
        rdata[15:0]  = photon_count;
        rdata[23:16] = photon_shift;
      end
      REG_EPOCH_COUNT: begin
        rdata = servo.epoch_count;
        read_only = 1'b1;
      end
      REG_PILOT_SEL: begin
        rdata[SEL_SELECT]  = pilot_select;
        rdata[SEL_PROTECT] = protect;
        rdata[SEL_AUTO]    = auto_switch;
      end
      REG_PILOT_SWITCH_CFG: begin
        rdata[7:0]   = switch_misses;
        rdata[23:8]  = qualify_n;
        rdata[27:24] = avg_log2;
      end
      REG_PILOT_STAT: begin
        rdata[STAT_ACTIVE] = servo.pilot_active;
        rdata[STAT_STANDBY_LSB+:2] = servo.standby_state;
        rdata[STAT_REFUSED] = switch_refused;
      end
      REG_SWITCH_COUNT: begin
        rdata = servo.switch_count;
        read_only = 1'b1;
      end
      REG_STANDBY_MISS: begin
        rdata = servo.standby_miss_count;
        read_only = 1'b1;
      end
      REG_PILOT_OFFSET_A: begin
        rdata = APB_DATA_W'(servo.offset_a);
        read_only = 1'b1;
      end
      REG_PILOT_OFFSET_B: begin
        rdata = APB_DATA_W'(servo.offset_b);
        read_only = 1'b1;
      end
      default: hit = 1'b0;
    endcase

    for (int j = 0; j < TEMPLATE_WORDS; j++) begin
      if (addr == REG_TEMPLATE0 + APB_ADDR_W'(4 * j)) begin
        rdata = template_word[j];
        hit   = 1'b1;
      end
    end
  end

  assign error   = hit && write && read_only;
  assign merged  = (rdata & ~wmask) | (wdata & wmask);
  assign command = wdata[1:0] & wmask[1:0];

  // Configuration
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      period_slots <= PERIOD_SLOTS_RESET;
      span_ppm <= SPAN_PPM_RESET;
      dwell_us <= DWELL_US_RESET;
      acq_ratio <= ACQ_RATIO_RESET;
      acq_min_peak <= ACQ_MIN_PEAK_RESET;
      template_word <= TEMPLATE_RESET;
      bw_hz <= BW_HZ_RESET;
      holdover_pilots <= HOLDOVER_PILOTS_RESET;
      closed_loop <= 1'b0;
      dco_shift <= DCO_SHIFT_RESET;
      slot_period <= PERIOD_NOMINAL;
      lock_n <= LOCK_N_RESET;
      settle_limit <= SETTLE_LIMIT_RESET;
      lock_win <= LOCK_WIN_RESET;
      photon_count <= PHOTON_COUNT_RESET;
      photon_shift <= PHOTON_SHIFT_RESET;
      protect <= 1'b0;
      auto_switch <= 1'b1;
      switch_misses <= SWITCH_MISSES_RESET;
      qualify_n <= QUALIFY_N_RESET;
      avg_log2 <= AVG_LOG2_RESET;
    end else if (write_commit) begin
      case (addr)
        REG_PILOT_CFG: begin
          period_slots <= merged[9:0];
          span_ppm <= merged[23:16];
          dwell_us <= merged[31:24];
        end
        REG_ACQ_TEST: begin
          acq_ratio <= merged[7:0];
          acq_min_peak <= merged[31:16];
        end
        REG_SERVO_CFG: begin
          bw_hz <= merged[15:0];
          holdover_pilots <= merged[31:16];
        end
        REG_SERVO_CTRL: begin
          closed_loop <= merged[0];
          dco_shift   <= merged[12:8];
        end
        REG_SLOT_PERIOD: slot_period <= merged;
        REG_LOCK_CFG: begin
          lock_n <= merged[7:0];
          settle_limit <= merged[15:8];
          lock_win <= merged[31:16];
        end
        REG_PHOTON_CFG: begin
          photon_count <= merged[15:0];
          photon_shift <= merged[23:16];
        end
        REG_PILOT_SEL: begin
          protect <= merged[SEL_PROTECT];
          auto_switch <= merged[SEL_AUTO];
        end
        REG_PILOT_SWITCH_CFG: begin
          switch_misses <= merged[7:0];
          qualify_n <= merged[23:8];
          avg_log2 <= merged[27:24];
        end
        default: ;
      endcase
      for (int j = 0; j < TEMPLATE_WORDS; j++) begin
        if (addr == REG_TEMPLATE0 + APB_ADDR_W'(4 * j)) begin
          template_word[j] <= merged;
        end
      end
    end
  end

  // SELECT: the servo's load wins over a write in the same cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pilot_select <= 1'b0;
    end else if (servo.pilot_active_load) begin
      pilot_select <= servo.pilot_active;
    end else if (write_commit && addr == REG_PILOT_SEL) begin
      pilot_select <= merged[SEL_SELECT];
    end
  end

  // SWITCH_REFUSED: a set in the cycle of a clear wins, as for the causes
  assign refused_clear = write_commit && addr == REG_PILOT_STAT && wdata[STAT_REFUSED]
      && wmask[STAT_REFUSED];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      switch_refused <= 1'b0;
    end else begin
      switch_refused <= (switch_refused && !refused_clear) || servo.switch_refused_pulse;
    end
  end

  // Second pilot's settings to the servo. They pass one more register than
  // the other settings, so a write reaches the servo in the second cycle
  // after its transfer, together with the SWITCH request written with it.
  assign switch_write = write_commit && addr == REG_PILOT_SEL && wdata[SEL_SWITCH]
      && wmask[SEL_SWITCH];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      servo.pilot_select <= 1'b0;
      servo.protect <= 1'b0;
      servo.auto_switch <= 1'b1;
      servo.switch_misses <= SWITCH_MISSES_RESET;
      servo.qualify_n <= QUALIFY_N_RESET;
      servo.avg_log2 <= AVG_LOG2_RESET;
      switch_written <= 1'b0;
      servo.switch_request <= 1'b0;
    end else begin
      servo.pilot_select <= pilot_select;
      servo.protect <= protect;
      servo.auto_switch <= auto_switch;
      servo.switch_misses <= switch_misses;
      servo.qualify_n <= qualify_n;
      servo.avg_log2 <= avg_log2;
      switch_written <= switch_write;
      servo.switch_request <= switch_written;
    end
  end

  // Command pulses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acq_start_pulse <= 1'b0;
      acq_abort_pulse <= 1'b0;
      restart_pulse   <= 1'b0;
    end else begin
      acq_start_pulse <= write_commit && addr == REG_ACQ_CTRL && command[0];
      acq_abort_pulse <= write_commit && addr == REG_ACQ_CTRL && command[1];
      restart_pulse   <= write_commit && addr == REG_SERVO_CTRL && command[1];
    end
  end

  // Unit controls
  assign servo.span_ppm = span_ppm;
  assign servo.dwell_us = dwell_us;
  assign servo.acq_start = acq_start_pulse;
  assign servo.acq_abort = acq_abort_pulse;
  assign servo.acq_ratio = acq_ratio;
  assign servo.acq_min_peak = acq_min_peak;
  assign servo.acq_template = template_word;
  assign servo.bw_hz = bw_hz;
  assign servo.holdover_pilots = holdover_pilots;
  assign servo.closed_loop = closed_loop;
  assign servo.restart = restart_pulse;
  assign servo.dco_shift = dco_shift;
  assign servo.period = slot_period;
  assign servo.lock_n = lock_n;
  assign servo.settle_limit = settle_limit;
  assign servo.lock_win = lock_win;
  assign servo.photon_count = photon_count;
  assign servo.photon_shift = photon_shift;

endmodule
