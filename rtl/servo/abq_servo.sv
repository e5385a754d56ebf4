// Servo. This build runs the epoch generator open loop from SLOT_PERIOD and
// keeps the period and its reciprocal as one working pair: a new period is
// taken only once its reciprocal is exact, and no epoch is published before
// the first pair exists. The loop, lock detector and holdover come later
// behind the same ports.
module abq_servo (
    input logic clk,
    input logic rst_n,

    abq_lane_if.monitor    lanes,
    abq_servo_ctl_if.servo ctl,
    abq_epoch_if.servo     epoch,
    abq_residual_if.servo  resid,

    output logic signed [abq_pkg::DCO_W-1:0] dco_word,
    output logic                             dco_strobe
);
  import abq_pkg::*;

  logic requested;
  logic [PERIOD_W-1:0] requested_period;
  logic recip_start;
  logic recip_busy;
  logic recip_done;
  logic [PERIOD_W-1:0] recip_period;
  logic [RECIP_W-1:0] recip_value;
  logic pair_valid;
  logic [PERIOD_W-1:0] period_work;
  logic [RECIP_W-1:0] recip_work;
  logic signed [PERIOD_W:0] dco_error;
  servo_state_e state;
  logic [31:0] epoch_count;

  // Reciprocal of every new period
  assign recip_start = !recip_busy && (!requested || ctl.period != requested_period);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      requested <= 1'b0;
      requested_period <= '0;
    end else if (recip_start) begin
      requested <= 1'b1;
      requested_period <= ctl.period;
    end
  end

  abq_recip u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (recip_start),
      .period_in(ctl.period),
      .busy     (recip_busy),
      .done     (recip_done),
      .period   (recip_period),
      .recip    (recip_value)
  );

  // Working pair
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pair_valid <= 1'b0;
    end else if (recip_done) begin
      pair_valid <= 1'b1;
    end
    if (recip_done) begin
      period_work <= recip_period;
      recip_work  <= recip_value;
      dco_error   <= $signed({1'b0, recip_period}) - $signed({1'b0, PERIOD_NOMINAL});
    end
  end

  abq_epoch_gen u_epoch_gen (
      .clk        (clk),
      .rst_n      (rst_n),
      .lanes      (lanes),
      .epoch      (epoch),
      .restart    (ctl.restart),
      .recip_valid(pair_valid),
      .period     (period_work),
      .recip      (recip_work),
      .dco_error  (dco_error),
      .dco_shift  (ctl.dco_shift),
      .state      (state),
      .dco_word   (dco_word),
      .dco_strobe (dco_strobe),
      .epoch_count(epoch_count)
  );

  // Status; the loop's counters and lock read 0 in open loop
  assign ctl.state = state;
  assign ctl.locked = 1'b0;
  assign ctl.freq_ppb = '0;
  assign ctl.phase_fs = '0;
  assign ctl.dco_word = dco_word;
  assign ctl.miss_count = '0;
  assign ctl.outlier_count = '0;
  assign ctl.lock_loss_count = '0;
  assign ctl.epoch_count = epoch_count;
  assign ctl.lock_gained_pulse = 1'b0;
  assign ctl.lock_lost_pulse = 1'b0;

endmodule
