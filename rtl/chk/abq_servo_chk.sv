// Checker of the servo: every epoch carries an exact reciprocal, open-loop
// epochs advance by exactly 256 periods, the DCO strobe is a single cycle
// per epoch, one cycle after it, and the second pilot switches only at a
// decision to a qualified standby
module abq_servo_chk (
    input logic clk,
    input logic rst_n,

    input logic                                           closed_mode,
    input logic                                           publish,
    input logic                                           restart,
    input abq_pkg::epoch_bundle_t                         bundle,
    input logic                                           ctl_restart,
    input abq_pkg::servo_state_e                          state,
    input logic                                           dco_strobe,
    input logic signed            [   abq_pkg::DCO_W-1:0] dco_word,
    input logic                   [                 31:0] epoch_count,
    input logic                                           recip_done,
    input logic                   [abq_pkg::PERIOD_W-1:0] recip_period,
    input logic                   [ abq_pkg::RECIP_W-1:0] recip_value,
    input abq_pkg::time_t                                 watermark,

    // Second pilot
    input abq_pkg::servo_state_e                                 loop_state,
    input logic                                                  loop_publish,
    input logic                                                  decide,
    input logic                                                  lose_lock,
    input logic                                                  recover,
    input logic                                                  recover_other,
    input logic                                                  start,
    input logic                                                  handoff,
    input logic                                                  protect,
    input logic                                                  qualified,
    input logic                                                  switch_now,
    input logic                                                  switch_pulse,
    input logic                                                  refused_pulse,
    input logic                                                  active,
    input abq_pkg::standby_state_e                               standby_state,
    input logic signed             [abq_pkg::PILOT_OFFSET_W+1:0] offset_active,
    input logic signed             [abq_pkg::PILOT_OFFSET_W+1:0] offset_a,
    input logic signed             [abq_pkg::PILOT_OFFSET_W+1:0] offset_b,
    input logic                    [abq_pkg::PILOT_OFFSET_W+1:0] pilot_period
);
  import abq_pkg::*;

  localparam int unsigned FIXED_W = TIME_W + EPOCH_FRAC_W;
  localparam int unsigned WIDE_W = 2 * RECIP_W + 1;
  localparam logic [WIDE_W-1:0] TWO_63 = WIDE_W'(1) << 63;

  // Properties that look back or ahead start one cycle after a reset, and
  // those that look two cycles back a cycle later
  logic out_of_reset;
  logic out_of_reset_two;

  abq_chk_reset u_reset (
      .clk         (clk),
      .rst_n       (rst_n),
      .out_of_reset(out_of_reset)
  );

  abq_chk_reset #(
      .CYCLES(2)
  ) u_reset_two (
      .clk         (clk),
      .rst_n       (rst_n),
      .out_of_reset(out_of_reset_two)
  );

  // R = floor(2^63 / period), or all ones where that needs 33 bits
  function automatic logic recip_exact(input logic [PERIOD_W-1:0] period,
                                       input logic [RECIP_W-1:0] recip);
    logic [WIDE_W-1:0] below;
    logic [WIDE_W-1:0] above;
    below = WIDE_W'(recip) * WIDE_W'(period);
    above = below + WIDE_W'(period);
    if (period <= PERIOD_W'(1) << (PERIOD_W - 1)) begin
      return recip == '1;
    end
    return below <= TWO_63 && above > TWO_63;
  endfunction

  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset && dco_strobe |=> !dco_strobe)
  else $error("servo: DCO strobe longer than one cycle");

  // The DCO port is registered, one cycle behind the epoch
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset |-> dco_strobe == $past(
      publish
  ))
  else $error("servo: DCO strobe not one cycle after an epoch");

  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset && dco_strobe |-> dco_word == $past(
      bundle.dco_word
  ))
  else $error("servo: DCO word differs from the epoch's");

  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset && ctl_restart |=> restart && !publish)
  else $error("servo: restart not passed on, or an epoch published with it");

  assert property (@(posedge clk) disable iff (!rst_n) publish |-> recip_exact(
      bundle.period, bundle.recip
  ) && (closed_mode ? bundle.state inside {SERVO_PULL_IN, SERVO_LOCKED, SERVO_HOLDOVER,
                                           SERVO_COAST} : bundle.state == SERVO_OPEN_LOOP))
  else $error("servo: epoch with a wrong reciprocal or state");

  assert property (@(posedge clk) disable iff (!rst_n) recip_done |-> recip_exact(
      recip_period, recip_value
  ))
  else $error("servo: reciprocal of %h is %h", recip_period, recip_value);

  assert property (@(posedge clk) disable iff (!rst_n)
      publish && !closed_mode |-> state == SERVO_OPEN_LOOP && !bundle.locked
          && bundle.phase_error == '0)
  else $error("servo: open-loop epoch published while idle, locked or with a phase error");

  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset && closed_mode == $past(
      closed_mode
  ) |-> epoch_count == $past(
      epoch_count
  ) + 32'(publish))
  else $error("servo: epoch count does not follow the epochs");

  // Each epoch is 256 periods of the previous one after it
  logic have_last;
  logic mode_last;
  logic [FIXED_W-1:0] last_epoch;
  logic [PERIOD_W-1:0] last_period;
  logic [PILOT_INDEX_W-1:0] last_index;
  logic [FIXED_W-1:0] expected;
  logic [FIXED_W-1:0] advance;

  assign expected = last_epoch + (FIXED_W'(last_period) << 8);
  assign advance  = {bundle.epoch, bundle.epoch_frac} - last_epoch;

  always_ff @(posedge clk) begin
    mode_last <= closed_mode;
    if (!rst_n || restart || closed_mode != mode_last) begin
      have_last <= 1'b0;
    end else if (publish) begin
      have_last <= 1'b1;
    end
    if (publish) begin
      last_epoch  <= {bundle.epoch, bundle.epoch_frac};
      last_period <= bundle.period;
      last_index  <= bundle.pilot_index;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      publish && !have_last |-> bundle.pilot_index == '0 && (closed_mode || bundle.epoch_frac == '0))
  else $error("servo: epoch 0 with index %0d", bundle.pilot_index);

  assert property (@(posedge clk) disable iff (!rst_n)
      publish && have_last |-> bundle.pilot_index == last_index + 1'b1
          && (closed_mode || {bundle.epoch, bundle.epoch_frac} == expected
          && (last_period == '0 || !advance[FIXED_W-1] && advance != '0)))
  else $error("servo: epoch %h does not follow %h", bundle.epoch, last_epoch[FIXED_W-1-:TIME_W]);

  // Timely epochs
  //
  // Once epochs run, the next one must be out before the watermark is one and
  // a half pilot periods past the newest, or the slot map would have no epoch
  // for the events that follow. Checked in closed loop, where the servo's own
  // decisions pace the epochs; open-loop benches may move the watermark
  // faster than the contract allows on purpose.
  //
  // A merge that drains a backlog moves the watermark faster than the count,
  // past pilots whose epochs the servo has not yet published. We hold the
  // check off for two pilot periods after the backlog exceeds the 13 cycles
  // within which the gate generator's reach is stated, which the
  // specification's rates never build. The backlog is measured against a
  // pace that follows the watermark up and otherwise gains one cycle a cycle.
  localparam int unsigned BACKLOG_MAX = 13;
  localparam int unsigned HOLD_OFF = 80;
  localparam int unsigned HOLD_OFF_W = $clog2(HOLD_OFF + 1);
  localparam time_t CYCLE = TIME_W'(1) << FINE_W;

  logic epochs_running;
  time_t newest_epoch;
  logic [PERIOD_W-PERIOD_FRAC_W-1:0] newest_period;
  time_t lead;
  logic late;
  time_t pace;
  time_t pace_next;
  time_t last_watermark;
  time_t backlog;
  logic [HOLD_OFF_W-1:0] drain_hold;

  always_ff @(posedge clk) begin
    if (!rst_n || restart || ctl_restart) begin
      epochs_running <= 1'b0;
    end else if (publish) begin
      epochs_running <= 1'b1;
    end
    if (publish) begin
      newest_epoch  <= bundle.epoch;
      newest_period <= bundle.period[PERIOD_W-1:PERIOD_FRAC_W];
    end
  end

  assign pace_next = pace + CYCLE;
  assign backlog   = pace - watermark;

  always_ff @(posedge clk) begin
    last_watermark <= watermark;
    if (!rst_n || time_before(watermark, last_watermark)) begin
      pace <= watermark;
      drain_hold <= '0;
    end else begin
      pace <= time_before(pace_next, watermark) ? watermark : pace_next;
      if (!backlog[TIME_W-1] && backlog > TIME_W'(BACKLOG_MAX) * CYCLE) begin
        drain_hold <= HOLD_OFF_W'(HOLD_OFF);
      end else if (drain_hold != '0) begin
        drain_hold <= drain_hold - 1'b1;
      end
    end
  end

  assign lead = watermark - newest_epoch;
  assign late = !lead[TIME_W-1] && lead > TIME_W'(384) * TIME_W'(newest_period);

  a_epoch_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      epochs_running && closed_mode && !publish && drain_hold == '0 |-> !late)
  else
    $error(
        "servo: watermark %h is 1.5 pilot periods past the newest epoch %h", watermark, newest_epoch
    );

  // Second pilot
  //
  // Exactly one pilot outcome per period: no second decision before the
  // period's epoch is out, and a decision that switches neither recovers
  // nor loses lock.
  localparam int unsigned D_W = PILOT_OFFSET_W + 2;
  localparam logic signed [D_W:0] FINE_UNIT = (D_W + 1)'(1) <<< 16;

  logic decided;
  logic signed [D_W:0] half_period;

  always_ff @(posedge clk) begin
    if (!rst_n || start || handoff || loop_state == SERVO_IDLE) begin
      decided <= 1'b0;
    end else if (decide) begin
      decided <= 1'b1;
    end else if (loop_publish) begin
      decided <= 1'b0;
    end
  end

  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) decide |-> !decided)
  else $error("servo: two decisions for one period");

  a_switch_at_decision :
  assert property (@(posedge clk) disable iff (!rst_n)
      switch_now |-> decide && qualified && !lose_lock && !recover
          && loop_state inside {SERVO_LOCKED, SERVO_HOLDOVER})
  else $error("servo: switch outside a decision or to a standby that is not qualified");

  a_switch_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset |-> switch_pulse == $past(
      switch_now
  ) && !(switch_pulse && refused_pulse))
  else $error("servo: switch pulse does not follow the switch, or comes with a refusal");

  // The active pilot changes only at a switch, a COAST recovery onto the
  // other pilot, a start or a hand-off, or while the loop is idle
  a_active_changes :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset && active != $past(
      active
  ) |-> $past(
      switch_now || recover_other || start || handoff || loop_state == SERVO_IDLE
  ))
  else $error("servo: active pilot changed without a switch");

  // The standby runs only while PROTECT is set and the loop is locked or
  // in holdover
  a_standby_runs :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset && standby_state != STANDBY_ABSENT |-> $past(
      protect
  ) && $past(
      loop_state
  ) inside {SERVO_LOCKED, SERVO_HOLDOVER})
  else $error("servo: standby %s with the loop in %s", standby_state.name(), loop_state.name());

  // Offsets stay within half a period; F moves by parts per million between
  // the writes, so one fine unit of slack is allowed
  assign half_period = $signed({2'b00, pilot_period[D_W-1:1]}) + FINE_UNIT;

  a_offsets_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      loop_state != SERVO_IDLE |-> (D_W + 1)'(offset_a) <= half_period
          && (D_W + 1)'(offset_a) >= -half_period && (D_W + 1)'(offset_b) <= half_period
          && (D_W + 1)'(offset_b) >= -half_period)
  else $error("servo: pilot offsets %h %h outside half a period", offset_a, offset_b);

  // The active offset is 0 in PULL_IN and COAST, once the rebase or the
  // recovery that led there has been written two cycles after its decision
  a_active_offset_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset_two && loop_state inside {SERVO_PULL_IN, SERVO_COAST}
          && $past(
      loop_state
  ) inside {SERVO_PULL_IN, SERVO_COAST} && $past(
      loop_state, 2
  ) inside {SERVO_PULL_IN, SERVO_COAST} |-> offset_active == '0)
  else $error("servo: active offset %h in %s", offset_active, loop_state.name());

endmodule

bind abq_servo abq_servo_chk u_servo_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .closed_mode  (closed_mode),
    .publish      (epoch.publish),
    .restart      (epoch.restart),
    .bundle       (epoch.bundle),
    .ctl_restart  (ctl.restart),
    .state        (state),
    .dco_strobe   (dco_strobe),
    .dco_word     (dco_word),
    .epoch_count  (epoch_count),
    .recip_done   (recip_done),
    .recip_period (recip_period),
    .recip_value  (recip_value),
    .watermark    (lanes.watermark),
    .loop_state   (loop_state),
    .loop_publish (loop_epoch.publish),
    .decide       (decide),
    .lose_lock    (lose_lock),
    .recover      (recover),
    .recover_other(recover_other),
    .start        (loop_start),
    .handoff      (loop_handoff),
    .protect      (ctl.protect),
    .qualified    (standby_qualified),
    .switch_now   (switch_now),
    .switch_pulse (switch_pulse),
    .refused_pulse(refused_pulse),
    .active       (active),
    .standby_state(standby_state),
    .offset_active(offset_active),
    .offset_a     (offset_a),
    .offset_b     (offset_b),
    .pilot_period (pilot_period)
);
