// Servo. Open-loop mode runs the epoch generator from SLOT_PERIOD; closed
// loop runs the PI loop, started by a hand-off from acquisition or, without
// one, by the first pilot with SLOT_PERIOD. Both keep the period and its
// reciprocal as one working pair, taken only once the reciprocal is exact,
// and publish no epoch before the first pair exists. The mode is taken from
// CLOSED_LOOP while both generators are idle and at every restart, and a
// hand-off always switches to closed loop, so the driver sequence locks
// without writing CLOSED_LOOP.
module abq_servo #(
    parameter int unsigned FREQ_SPAN = 32'h0004_0000,
    parameter int unsigned PHASE_LIMIT = 32'h0000_8000,
    parameter int unsigned OFFSET_LIMIT = 1024,
    parameter int unsigned LOCK_WIN_MAX = 16384
) (
    input logic clk,
    input logic rst_n,

    abq_lane_if.monitor      lanes,
    abq_servo_ctl_if.servo   ctl,
    abq_epoch_if.servo       epoch,
    abq_residual_if.servo    resid,
    abq_acq_handoff_if.servo handoff,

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
  servo_state_e open_state;
  servo_state_e loop_state;
  logic [31:0] epoch_count;
  logic [31:0] open_count;
  logic [31:0] loop_count;
  logic closed_mode;
  logic signed [DCO_W-1:0] open_dco_word;
  logic open_dco_strobe;
  logic signed [DCO_W-1:0] loop_dco_word;
  logic loop_dco_strobe;
  logic [PERIOD_W-1:0] target_period;
  logic [PERIOD_W-1:0] loop_period;
  logic loop_locked;
  logic gear_restart;
  logic gear_lock;
  logic tick;
  logic hold_done;
  logic [31:0] kp;
  logic [31:0] ki;
  logic [15:0] gear_bw;
  logic signed [31:0] photon_offset;
  logic [31:0] miss_count;
  logic [31:0] outlier_count;
  logic [31:0] lock_loss_count;
  logic lock_gained_pulse;
  logic lock_lost_pulse;
  logic signed [31:0] freq_ppb;
  logic signed [31:0] phase_fs;

  // Second pilot
  localparam int unsigned D_W = PILOT_OFFSET_W + 2;
  localparam int unsigned PILOT_OFFSET_FRAC_W_IN = 16;
  logic [15:0] lock_win;
  logic active;
  logic signed [D_W-1:0] offset_active;
  logic signed [D_W-1:0] offset_other;
  logic signed [D_W-1:0] offset_a;
  logic signed [D_W-1:0] offset_b;
  logic [D_W-1:0] pilot_period;
  logic decide;
  logic lose_lock;
  logic rebase;
  logic recover;
  logic recover_other;
  logic active_found;
  logic other_found;
  logic signed [37:0] other_error;
  logic [1:0] other_drops;
  logic loop_start;
  logic signed [31:0] photon_used;
  logic loop_clear;
  logic loop_handoff;
  standby_state_e standby_state;
  logic standby_open;
  logic standby_measure;
  logic standby_seed;
  logic standby_hold;
  logic standby_qualified;
  logic seed_write;
  logic mean_write;
  logic signed [D_W-1:0] write_value;
  logic [31:0] standby_miss_count;
  logic switch_now;
  logic release_standby;
  logic active_load;
  logic switch_pulse;
  logic refused_pulse;
  logic [31:0] switch_count;

  abq_epoch_if open_epoch ();
  abq_epoch_if loop_epoch ();

  // Mode
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      closed_mode <= 1'b0;
    end else if (handoff.valid) begin
      closed_mode <= 1'b1;
    end else if (ctl.restart || open_state == SERVO_IDLE && loop_state == SERVO_IDLE) begin
      closed_mode <= ctl.closed_loop;
    end
  end

  // Reciprocal of every new period: SLOT_PERIOD, or F while the loop runs
  assign target_period = closed_mode && loop_state != SERVO_IDLE ? loop_period : ctl.period;
  assign recip_start   = !recip_busy && (!requested || target_period != requested_period);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      requested <= 1'b0;
      requested_period <= '0;
    end else if (recip_start) begin
      requested <= 1'b1;
      requested_period <= target_period;
    end
  end

  abq_recip u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (recip_start),
      .period_in(target_period),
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

  // Pilot events for both modes
  logic [LANES-1:0] pilot_a;
  logic [LANES-1:0] pilot_b;
  logic pilot_seen;
  time_t pilot_time;
  time_t watermark_late;

  abq_pilot_tap u_pilot_tap (
      .clk           (clk),
      .rst_n         (rst_n),
      .lanes         (lanes),
      .select        (ctl.pilot_select),
      .pilot_a       (pilot_a),
      .pilot_b       (pilot_b),
      .pilot_seen    (pilot_seen),
      .pilot_time    (pilot_time),
      .watermark_late(watermark_late)
  );

  abq_epoch_gen u_epoch_gen (
      .clk           (clk),
      .rst_n         (rst_n),
      .epoch         (open_epoch),
      .pilot_seen    (pilot_seen),
      .pilot_time    (pilot_time),
      .watermark_late(watermark_late),
      .pilot_b       (ctl.pilot_select),
      .restart       (ctl.restart || closed_mode),
      .recip_valid   (pair_valid),
      .period        (period_work),
      .recip         (recip_work),
      .dco_error     (dco_error),
      .dco_shift     (ctl.dco_shift),
      .state         (open_state),
      .dco_word      (open_dco_word),
      .dco_strobe    (open_dco_strobe),
      .epoch_count   (open_count)
  );

  // LOCK_WIN is held to LOCK_WIN_MAX while the decision can come late
  always_ff @(posedge clk) begin
    lock_win <= (ctl.protect || offset_active != '0) && ctl.lock_win > 16'(LOCK_WIN_MAX)
        ? 16'(LOCK_WIN_MAX) : ctl.lock_win;
  end

  assign loop_clear   = !(closed_mode || handoff.valid) || ctl.restart;
  assign loop_handoff = !loop_clear && handoff.valid;

  // Closed loop
  abq_servo_gain u_gain (
      .clk      (clk),
      .rst_n    (rst_n),
      .restart  (gear_restart),
      .lock     (gear_lock),
      .tick     (tick),
      .bw_hz    (ctl.bw_hz),
      .kp       (kp),
      .ki       (ki),
      .hold_done(hold_done),
      .bandwidth(gear_bw)
  );

  abq_servo_photon #(
      .OFFSET_LIMIT(OFFSET_LIMIT)
  ) u_photon (
      .clk         (clk),
      .rst_n       (rst_n),
      .resid       (resid),
      .clear       (!closed_mode || ctl.restart || gear_restart || loop_state == SERVO_IDLE),
      .enable      (loop_state == SERVO_LOCKED),
      .photon_count(ctl.photon_count),
      .photon_shift(ctl.photon_shift),
      .bandwidth   (gear_bw),
      .period      (period_work),
      .offset      (photon_offset)
  );

  abq_servo_loop #(
      .FREQ_SPAN  (FREQ_SPAN),
      .PHASE_LIMIT(PHASE_LIMIT)
  ) u_loop (
      .clk              (clk),
      .rst_n            (rst_n),
      .lanes            (lanes),
      .pilot_a          (pilot_a),
      .pilot_b          (pilot_b),
      .pilot_seen       (pilot_seen),
      .pilot_time       (pilot_time),
      .watermark_late   (watermark_late),
      .handoff          (handoff),
      .epoch            (loop_epoch),
      .enable           (closed_mode || handoff.valid),
      .restart          (ctl.restart),
      .pair_valid       (pair_valid),
      .pair_period      (period_work),
      .pair_recip       (recip_work),
      .slot_period      (ctl.period),
      .lock_n           (ctl.lock_n),
      .settle_limit     (ctl.settle_limit),
      .lock_win         (lock_win),
      .holdover_pilots  (ctl.holdover_pilots),
      .dco_shift        (ctl.dco_shift),
      .kp               (kp),
      .ki               (ki),
      .hold_done        (hold_done),
      .photon_offset    (photon_offset),
      .active           (active),
      .select           (ctl.pilot_select),
      .protect          (ctl.protect),
      .offset_active    (offset_active),
      .offset_other     (offset_other),
      .standby_open     (standby_open),
      .standby_measure  (standby_measure),
      .standby_seed     (standby_seed),
      .standby_hold     (standby_hold),
      .switch_now       (switch_now),
      .state            (loop_state),
      .locked           (loop_locked),
      .loop_period      (loop_period),
      .gear_restart     (gear_restart),
      .gear_lock        (gear_lock),
      .tick             (tick),
      .dco_word         (loop_dco_word),
      .dco_strobe       (loop_dco_strobe),
      .epoch_count      (loop_count),
      .miss_count       (miss_count),
      .outlier_count    (outlier_count),
      .lock_loss_count  (lock_loss_count),
      .lock_gained_pulse(lock_gained_pulse),
      .lock_lost_pulse  (lock_lost_pulse),
      .freq_ppb         (freq_ppb),
      .phase_fs         (phase_fs),
      .decide           (decide),
      .lose_lock        (lose_lock),
      .rebase           (rebase),
      .recover          (recover),
      .recover_other    (recover_other),
      .active_found     (active_found),
      .other_found      (other_found),
      .other_error      (other_error),
      .other_drops      (other_drops),
      .pilot_period     (pilot_period),
      .start            (loop_start),
      .photon_used      (photon_used)
  );

  // Second pilot: the standby detector and the switch
  abq_servo_standby u_standby (
      .clk            (clk),
      .rst_n          (rst_n),
      .lanes          (lanes),
      .pilot_other    (active ? pilot_a : pilot_b),
      .run            (ctl.protect && (loop_state == SERVO_LOCKED || loop_state == SERVO_HOLDOVER)),
      .clear          (loop_clear),
      .release_standby(release_standby),
      .decide         (decide),
      .lose_lock      (lose_lock),
      .found          (other_found),
      .error          (other_error),
      .drops          (other_drops),
      .offset         (offset_other),
      .photon_offset  (photon_used),
      .pilot_period   (pilot_period),
      .publish        (loop_epoch.publish),
      .epoch          (loop_epoch.bundle.epoch),
      .epoch_frac     (loop_epoch.bundle.epoch_frac[EPOCH_FRAC_W-1-:16]),
      .qualify_n      (ctl.qualify_n),
      .avg_log2       (ctl.avg_log2),
      .switch_misses  (ctl.switch_misses),
      .state          (standby_state),
      .open           (standby_open),
      .measure        (standby_measure),
      .seed           (standby_seed),
      .hold           (standby_hold),
      .qualified      (standby_qualified),
      .seed_write     (seed_write),
      .mean_write     (mean_write),
      .write_value    (write_value),
      .miss_count     (standby_miss_count)
  );

  abq_servo_switch u_switch (
      .clk            (clk),
      .rst_n          (rst_n),
      .select         (ctl.pilot_select),
      .protect        (ctl.protect),
      .auto_switch    (ctl.auto_switch),
      .switch_request (ctl.switch_request),
      .switch_misses  (ctl.switch_misses),
      .state          (loop_state),
      .clear          (loop_clear),
      .start          (loop_start),
      .handoff        (loop_handoff),
      .handoff_pilot  (handoff.pilot_b),
      .decide         (decide),
      .lose_lock      (lose_lock),
      .rebase         (rebase),
      .recover        (recover),
      .recover_other  (recover_other),
      .active_found   (active_found),
      .pilot_period   (pilot_period),
      .qualified      (standby_qualified),
      .seed_write     (seed_write),
      .mean_write     (mean_write),
      .write_value    (write_value),
      .active         (active),
      .switch_now     (switch_now),
      .release_standby(release_standby),
      .offset_active  (offset_active),
      .offset_other   (offset_other),
      .offset_a       (offset_a),
      .offset_b       (offset_b),
      .active_load    (active_load),
      .switch_pulse   (switch_pulse),
      .refused_pulse  (refused_pulse),
      .switch_count   (switch_count)
  );

  // Epochs of the mode in force
  assign epoch.publish = closed_mode ? loop_epoch.publish : open_epoch.publish;
  assign epoch.restart = closed_mode ? loop_epoch.restart : open_epoch.restart;
  assign epoch.bundle = closed_mode ? loop_epoch.bundle : open_epoch.bundle;
  assign state = closed_mode ? loop_state : open_state;
  assign epoch_count = closed_mode ? loop_count : open_count;

  // DCO port, registered so the mode select stays off the output path
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dco_word   <= '0;
      dco_strobe <= 1'b0;
    end else begin
      dco_word   <= closed_mode ? loop_dco_word : open_dco_word;
      dco_strobe <= closed_mode ? loop_dco_strobe : open_dco_strobe;
    end
  end

  // Status; lock, frequency and phase read 0 in open loop
  assign ctl.state = state;
  assign ctl.locked = closed_mode && loop_locked;
  assign ctl.freq_ppb = closed_mode ? freq_ppb : '0;
  assign ctl.phase_fs = closed_mode ? phase_fs : '0;
  assign ctl.dco_word = dco_word;
  assign ctl.miss_count = miss_count;
  assign ctl.outlier_count = outlier_count;
  assign ctl.lock_loss_count = lock_loss_count;
  assign ctl.epoch_count = epoch_count;
  assign ctl.lock_gained_pulse = lock_gained_pulse;
  assign ctl.lock_lost_pulse = lock_lost_pulse;
  assign ctl.pilot_active = active;
  assign ctl.pilot_active_load = active_load;
  assign ctl.standby_state = standby_state;
  assign ctl.switch_pulse = switch_pulse;
  assign ctl.switch_refused_pulse = refused_pulse;
  assign ctl.switch_count = switch_count;
  assign ctl.standby_miss_count = standby_miss_count;
  assign ctl.offset_a = PILOT_OFFSET_W'(offset_a >>> (PILOT_OFFSET_FRAC_W_IN - PILOT_OFFSET_FRAC_W));
  assign ctl.offset_b = PILOT_OFFSET_W'(offset_b >>> (PILOT_OFFSET_FRAC_W_IN - PILOT_OFFSET_FRAC_W));

endmodule
