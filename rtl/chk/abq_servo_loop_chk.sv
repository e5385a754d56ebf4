// Checker of the closed servo loop: F and phi stay inside their limits and
// move only in the direction of their increment, the saturating step is
// exact while not clamped, the pilot queue never overruns, and lock
// implies a locked or holdover state
module abq_servo_loop_chk #(
    parameter int unsigned PHASE_LIMIT = 32'h0000_8000
) (
    input logic clk,
    input logic rst_n,

    input abq_pkg::servo_state_e        state,
    input logic                         locked,
    input logic                         update,
    input logic                         restart_loop,
    input logic                  [63:0] freq,
    input logic                  [63:0] freq_low,
    input logic                  [63:0] freq_high,
    input logic signed           [63:0] phi,
    input logic signed           [70:0] kp_product,
    input logic signed           [70:0] ki_product,
    input logic signed           [65:0] phi_step,
    input logic signed           [63:0] phi_next,
    input logic signed           [65:0] freq_step,
    input logic                  [63:0] freq_next,
    input logic                         publish,
    input logic                         epoch_restart,
    input logic                  [ 7:0] pilot_index,
    input logic                  [ 7:0] bundle_index
);
  import abq_pkg::*;

  localparam logic signed [63:0] PHI_HIGH = 64'(PHASE_LIMIT) <<< 32;

  localparam int unsigned WIDE_W = 67;

  logic running;
  assign running = state != SERVO_IDLE;

  // Properties that look back or ahead start one cycle after a reset
  logic out_of_reset;

  abq_chk_reset u_reset (
      .clk         (clk),
      .rst_n       (rst_n),
      .out_of_reset(out_of_reset)
  );

  // Saturating steps where they are applied, as the proof of abq_servo_sat
  // states them for any step: from a value inside ordered limits the next
  // value is inside them, moves only in the direction of the step and
  // equals value + step while that fits
  logic signed [WIDE_W-1:0] phi_wide;
  logic signed [WIDE_W-1:0] phi_next_wide;
  logic signed [WIDE_W-1:0] phi_sum;
  logic signed [WIDE_W-1:0] freq_wide;
  logic signed [WIDE_W-1:0] freq_next_wide;
  logic signed [WIDE_W-1:0] freq_low_wide;
  logic signed [WIDE_W-1:0] freq_high_wide;
  logic signed [WIDE_W-1:0] freq_sum;
  logic phi_inside;
  logic freq_inside;

  assign phi_wide = WIDE_W'(phi);
  assign phi_next_wide = WIDE_W'(phi_next);
  assign phi_sum = phi_wide + WIDE_W'(phi_step);
  assign phi_inside = phi <= PHI_HIGH && phi >= -PHI_HIGH;
  assign freq_wide = $signed({3'b000, freq});
  assign freq_next_wide = $signed({3'b000, freq_next});
  assign freq_low_wide = $signed({3'b000, freq_low});
  assign freq_high_wide = $signed({3'b000, freq_high});
  assign freq_sum = freq_wide + WIDE_W'(freq_step);
  assign freq_inside = freq_low <= freq_high && freq >= freq_low && freq <= freq_high;

  assert property (@(posedge clk) disable iff (!rst_n)
      update && !restart_loop && phi_inside |-> phi_next <= PHI_HIGH && phi_next >= -PHI_HIGH
      && (phi_step < 0 || phi_next_wide >= phi_wide) && (phi_step >= 0 || phi_next_wide <= phi_wide)
      && (phi_sum > WIDE_W'(PHI_HIGH) || phi_sum < -WIDE_W'(PHI_HIGH) || phi_next_wide == phi_sum))
  else $error("servo loop: phi step %h from %h gives %h", phi_step, phi, phi_next);

  assert property (@(posedge clk) disable iff (!rst_n)
      update && !restart_loop && freq_inside |-> freq_next >= freq_low && freq_next <= freq_high
      && (freq_step < 0 || freq_next_wide >= freq_wide)
      && (freq_step >= 0 || freq_next_wide <= freq_wide)
      && (freq_sum > freq_high_wide || freq_sum < freq_low_wide || freq_next_wide == freq_sum))
  else $error("servo loop: F step %h from %h gives %h", freq_step, freq, freq_next);

  // Accumulators saturate rather than wrap
  assert property (@(posedge clk) disable iff (!rst_n) running |-> freq >= freq_low && freq <= freq_high)
  else $error("servo loop: F %h outside [%h, %h]", freq, freq_low, freq_high);

  assert property (@(posedge clk) disable iff (!rst_n) running |-> phi <= PHI_HIGH && phi >= -PHI_HIGH)
  else $error("servo loop: phi %h outside its limit", phi);

  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset && update && !restart_loop && kp_product >= 0 |=> phi >= $past(
      phi
  ))
  else $error("servo loop: phi wrapped downwards");

  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset && update && !restart_loop && kp_product < 0 |=> phi <= $past(
      phi
  ))
  else $error("servo loop: phi wrapped upwards");

  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset && update && !restart_loop && ki_product >= 0 |=> freq >= $past(
      freq
  ))
  else $error("servo loop: F wrapped downwards");

  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset && update && !restart_loop && ki_product < 0 |=> freq <= $past(
      freq
  ))
  else $error("servo loop: F wrapped upwards");

  // Lock and bundles
  assert property (@(posedge clk) disable iff (!rst_n)
      locked |-> state == SERVO_LOCKED || state == SERVO_HOLDOVER)
  else $error("servo loop: locked in state %s", state.name());

  assert property (@(posedge clk) disable iff (!rst_n) publish |-> !epoch_restart)
  else $error("servo loop: epoch published with a restart");

  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset && publish |=> bundle_index == $past(
      pilot_index
  ))
  else $error("servo loop: bundle index does not follow the pilot count");

endmodule

bind abq_servo_loop abq_servo_loop_chk #(
    .PHASE_LIMIT(PHASE_LIMIT)
) u_servo_loop_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .state        (state),
    .locked       (locked),
    .update       (stage[UPDATE_STAGE]),
    .restart_loop (stop || take_first || take_handoff),
    .freq         (freq),
    .freq_low     (freq_low),
    .freq_high    (freq_high),
    .phi          (phi),
    .kp_product   (kp_product_late),
    .ki_product   (ki_product_late),
    .phi_step     (phi_step),
    .phi_next     (phi_next),
    .freq_step    (freq_step),
    .freq_next    (freq_next),
    .publish      (publish_now && !stop && !take_handoff),
    .epoch_restart(take_handoff || rebase_restart),
    .pilot_index  (pilot_index),
    .bundle_index (epoch.bundle.pilot_index)
);
