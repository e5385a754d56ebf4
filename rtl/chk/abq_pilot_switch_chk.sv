// Assertions on the second pilot's switch, bound into abq_servo: the
// properties of both tasks of formal/pilot_switch.sby
module abq_pilot_switch_chk #(
    parameter int unsigned DECIDE_GAP = 4,
    parameter int unsigned ERR_W = 38
) (
    input logic clk,
    input logic rst_n,

    // Loop
    input abq_pkg::servo_state_e state,
    input logic                  clear,
    input logic                  start,
    input logic                  handoff,
    input logic                  decide,
    input logic                  lose_lock,
    input logic                  rebase,
    input logic                  recover,
    input logic                  recover_other,
    input logic                  publish,

    // Outcome of a decision
    input logic signed [ERR_W-1:0] active_error,
    input logic signed [ERR_W-1:0] other_error,
    input logic                    error_measured,
    input logic signed [ERR_W-1:0] error_apply,

    // Standby
    input abq_pkg::standby_state_e standby_state,

    // Switch
    input logic        switch_request,
    input logic        active,
    input logic        switch_now,
    input logic        release_standby,
    input logic        active_load,
    input logic        switch_pulse,
    input logic        refused_pulse,
    input logic [31:0] switch_count
);
  import abq_pkg::*;

  // Properties that look back or ahead start one cycle after a reset
  logic out_of_reset;

  abq_chk_reset u_reset (
      .clk         (clk),
      .rst_n       (rst_n),
      .out_of_reset(out_of_reset)
  );

  logic running;
  logic forced;
  logic dropped;
  logic decided;

  assign running = state == SERVO_LOCKED || state == SERVO_HOLDOVER;
  assign forced  = handoff || start || state == SERVO_IDLE;
  assign dropped = clear || start || handoff;

  // A decision made since the last epoch of the loop, or since it started
  always_ff @(posedge clk) begin
    if (!rst_n || dropped) begin
      decided <= 1'b0;
    end else if (decide) begin
      decided <= 1'b1;
    end else if (publish) begin
      decided <= 1'b0;
    end
  end

  // Loop: one decision per period, decisions apart, lock lost and
  // recoveries only at decisions
  one_decision_per_period :
  assert property (@(posedge clk) disable iff (!rst_n) decide |-> !decided);

  decisions_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset && decide |=> !decide [* DECIDE_GAP - 1]);

  lock_lost_at_decision :
  assert property (@(posedge clk) disable iff (!rst_n) lose_lock |-> decide);

  rebase_at_lock_loss :
  assert property (@(posedge clk) disable iff (!rst_n) rebase |-> lose_lock);

  recovery_at_decision_in_coast :
  assert property (@(posedge clk) disable iff (!rst_n) recover |-> decide && state == SERVO_COAST);

  recovery_on_other_is_recovery :
  assert property (@(posedge clk) disable iff (!rst_n) recover_other |-> recover);

  no_start_at_decision :
  assert property (@(posedge clk) disable iff (!rst_n) !(start && decide));

  // The outcome applied at a decision is the active pilot's, or the other
  // pilot's at a recovery from COAST onto it
  outcome_applied :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset && decide |=> error_measured ? error_apply == $past(
      recover_other ? other_error : active_error
  ) : error_apply == '0);

  // Switch only at a decision that keeps lock in LOCKED or HOLDOVER, and
  // only to a standby that the decision leaves QUALIFIED
  switch_at_decision :
  assert property (@(posedge clk) disable iff (!rst_n) switch_now |-> decide);

  switch_keeps_lock :
  assert property (@(posedge clk) disable iff (!rst_n) switch_now |-> running && !lose_lock);

  switch_to_standby :
  assert property (@(posedge clk) disable iff (!rst_n)
      switch_now |-> standby_state != STANDBY_ABSENT);

  switch_to_qualified :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset && switch_now && !clear |=> standby_state == STANDBY_QUALIFIED);

  // The active pilot moves only at a switch, a recovery on the other pilot,
  // a start, a hand-off or in IDLE, and a switch moves it once
  active_moves_for_cause :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset && active != $past(
      active
  ) |-> $past(
      switch_now || recover_other || forced
  ));

  switch_moves_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset && switch_now && !forced |=> active != $past(
      active
  ));

  // Each switch pulses, loads SELECT, counts once and frees the standby
  switch_announced :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset |-> switch_pulse == $past(
      switch_now
  ) && release_standby == $past(
      switch_now
  ));

  switch_loads_select :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset && switch_now |=> active_load);

  switch_counted :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset |-> switch_count == $past(
      switch_count
  ) + 32'($past(
      switch_now
  ) && $past(
      switch_count
  ) != '1));

  // A request outside LOCKED and HOLDOVER is refused in the next cycle, and
  // a switch is refused as well only when a restart, start or hand-off
  // drops the request in the same cycle
  request_refused_outside_lock :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset && switch_request && !running |=> refused_pulse);

  switch_not_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset && switch_now && !(switch_request && !running) && !dropped
      |=> !refused_pulse);

  // Every request taken in LOCKED or HOLDOVER is answered at the first
  // decision after it, by a switch or a refusal
  logic request_owed;

  always_ff @(posedge clk) begin
    if (!rst_n || dropped) begin
      request_owed <= 1'b0;
    end else if (switch_request && running) begin
      request_owed <= 1'b1;
    end else if (decide) begin
      request_owed <= 1'b0;
    end
  end

  request_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset && request_owed && decide && !dropped |=> switch_pulse || refused_pulse);

  switch_not_at_restart :
  assert property (@(posedge clk) disable iff (!rst_n) dropped |-> !switch_now);

endmodule

bind abq_servo abq_pilot_switch_chk u_pilot_switch_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .state          (loop_state),
    .clear          (loop_clear),
    .start          (loop_start),
    .handoff        (loop_handoff),
    .decide         (decide),
    .lose_lock      (lose_lock),
    .rebase         (rebase),
    .recover        (recover),
    .recover_other  (recover_other),
    .publish        (loop_epoch.publish),
    .active_error   (u_loop.u_detect.error[active]),
    .other_error    (u_loop.u_detect.error[!active]),
    .error_measured (u_loop.error_measured),
    .error_apply    (u_loop.error_apply),
    .standby_state  (standby_state),
    .switch_request (ctl.switch_request),
    .active         (active),
    .switch_now     (switch_now),
    .release_standby(release_standby),
    .active_load    (active_load),
    .switch_pulse   (switch_pulse),
    .refused_pulse  (refused_pulse),
    .switch_count   (switch_count)
);
