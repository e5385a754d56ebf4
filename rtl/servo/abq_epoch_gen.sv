// Open-loop epoch generator. The first pilot event on the lanes after reset
// or restart gives epoch 0 at its own time; every later epoch adds 256 slot
// periods in 60.22 fixed point and is published once the watermark reaches
// the previous epoch plus half a pilot period. Epoch 0 goes out two cycles
// after its pilot's lane cycle and every later one four cycles after the
// watermark's crossing cycle; the slot map relies on both latencies. The
// next epoch and the half-period point take two cycles after a publish, so
// publishes are at least four cycles apart.
module abq_epoch_gen (
    input logic clk,
    input logic rst_n,

    abq_epoch_if.servo epoch,

    // Pilot tap
    input logic           pilot_seen,
    input abq_pkg::time_t pilot_time,
    input abq_pkg::time_t watermark_late,
    input logic           pilot_b,

    input logic                                restart,
    input logic                                recip_valid,
    input logic        [abq_pkg::PERIOD_W-1:0] period,
    input logic        [ abq_pkg::RECIP_W-1:0] recip,
    input logic signed [  abq_pkg::PERIOD_W:0] dco_error,
    input logic        [                  4:0] dco_shift,

    output abq_pkg::servo_state_e                      state,
    output logic signed           [abq_pkg::DCO_W-1:0] dco_word,
    output logic                                       dco_strobe,
    output logic                  [              31:0] epoch_count
);
  import abq_pkg::*;

  localparam int unsigned FIXED_W = TIME_W + EPOCH_FRAC_W;
  localparam int unsigned PILOT_SHIFT = 8;
  localparam int unsigned HALF_PILOT_SHIFT = 7;
  localparam int unsigned LOW_W = PERIOD_W + PILOT_SHIFT;
  localparam logic signed [DCO_W-1:0] DCO_MAX = {1'b0, {(DCO_W - 1) {1'b1}}};
  localparam logic signed [DCO_W-1:0] DCO_MIN = {1'b1, {(DCO_W - 1) {1'b0}}};
  localparam logic signed [PERIOD_W:0] DCO_MAX_WIDE = (PERIOD_W + 1)'(DCO_MAX);
  localparam logic signed [PERIOD_W:0] DCO_MIN_WIDE = (PERIOD_W + 1)'(DCO_MIN);

  typedef logic [FIXED_W-1:0] fixed_t;

  fixed_t current;
  fixed_t next_epoch;
  time_t half_point;
  logic half_valid;
  logic advance;
  logic advance_high;
  logic [LOW_W:0] next_low;
  logic [LOW_W:0] half_low;
  logic crossed;
  logic take_first;
  logic take_next;
  logic signed [PERIOD_W:0] dco_shifted;
  logic signed [DCO_W-1:0] dco_next;

  // Publish decisions
  assign take_first = state == SERVO_IDLE && recip_valid && pilot_seen && !restart;
  assign take_next = state == SERVO_OPEN_LOOP && half_valid && crossed && !restart;
  assign current = {epoch.bundle.epoch, epoch.bundle.epoch_frac};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= SERVO_IDLE;
      epoch.publish <= 1'b0;
      epoch.restart <= 1'b0;
      advance <= 1'b0;
      advance_high <= 1'b0;
      half_valid <= 1'b0;
      crossed <= 1'b0;
      epoch_count <= '0;
    end else begin
      epoch.publish <= take_first || take_next;
      epoch.restart <= restart;
      advance <= take_first || take_next;
      advance_high <= advance && !(take_first || take_next || restart);
      crossed <= half_valid && !time_before(watermark_late, half_point) && !take_next;
      if (restart) begin
        state <= SERVO_IDLE;
        half_valid <= 1'b0;
        crossed <= 1'b0;
      end else if (take_first) begin
        state <= SERVO_OPEN_LOOP;
      end
      if (take_first || take_next || restart) begin
        half_valid <= 1'b0;
      end else if (advance_high) begin
        half_valid <= 1'b1;
      end
      if (take_first || take_next) begin
        epoch_count <= epoch_count + 1'b1;
      end
    end
  end

  // Next epoch and the half-period point: the low bits, which hold the
  // shifted period, with their carry, then the carry into the high bits
  always_ff @(posedge clk) begin
    if (advance) begin
      next_low <= {1'b0, current[LOW_W-1:0]} + ((LOW_W + 1)'(epoch.bundle.period) << PILOT_SHIFT);
      half_low <= {1'b0, current[LOW_W-1:0]}
          + ((LOW_W + 1)'(epoch.bundle.period) << HALF_PILOT_SHIFT);
    end
    if (advance_high) begin
      next_epoch <= {current[FIXED_W-1:LOW_W] + next_low[LOW_W], next_low[LOW_W-1:0]};
      half_point <= time_t'({current[FIXED_W-1:LOW_W] + half_low[LOW_W], half_low[LOW_W-1:0]}
          >> EPOCH_FRAC_W);
    end
  end

  // DCO word of the period in force
  assign dco_shifted = dco_error >>> dco_shift;
  always_comb begin
    if (dco_shifted > DCO_MAX_WIDE) begin
      dco_next = DCO_MAX;
    end else if (dco_shifted < DCO_MIN_WIDE) begin
      dco_next = DCO_MIN;
    end else begin
      dco_next = DCO_W'(dco_shifted);
    end
  end

  // Bundle
  always_ff @(posedge clk) begin
    if (take_first || take_next) begin
      epoch.bundle.epoch <= take_first ? pilot_time : next_epoch[EPOCH_FRAC_W+:TIME_W];
      epoch.bundle.epoch_frac <= take_first ? '0 : next_epoch[EPOCH_FRAC_W-1:0];
      epoch.bundle.pilot_index <= take_first ? '0 : epoch.bundle.pilot_index + 1'b1;
      epoch.bundle.period <= period;
      epoch.bundle.recip <= recip;
      epoch.bundle.state <= SERVO_OPEN_LOOP;
      epoch.bundle.locked <= 1'b0;
      epoch.bundle.phase_error <= '0;
      epoch.bundle.dco_word <= dco_next;
      epoch.bundle.pilot_b <= take_first ? pilot_b : epoch.bundle.pilot_b;
    end
  end

  // DCO output, strobed with each epoch
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dco_word   <= '0;
      dco_strobe <= 1'b0;
    end else begin
      dco_strobe <= take_first || take_next;
      if (take_first || take_next) begin
        dco_word <= dco_next;
      end
    end
  end

endmodule
