// Checker of the closed servo loop: F and phi stay inside their limits and
// move only in the direction of their increment, the pilot queue never
// overruns, and lock implies a locked or holdover state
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
    input logic                  [ 3:0] queue_count,
    input logic                  [ 1:0] push_count,
    input logic                         pop,
    input logic                         publish,
    input logic                         epoch_restart,
    input logic                  [ 7:0] pilot_index,
    input logic                  [ 7:0] bundle_index
);
  import abq_pkg::*;

  localparam logic signed [63:0] PHI_HIGH = 64'(PHASE_LIMIT) <<< 32;
  localparam int unsigned QUEUE_DEPTH = 8;

  logic running;
  assign running = state != SERVO_IDLE;

  // Accumulators saturate rather than wrap
  assert property (@(posedge clk) disable iff (!rst_n) running |-> freq >= freq_low && freq <= freq_high)
  else $error("servo loop: F %h outside [%h, %h]", freq, freq_low, freq_high);

  assert property (@(posedge clk) disable iff (!rst_n) running |-> phi <= PHI_HIGH && phi >= -PHI_HIGH)
  else $error("servo loop: phi %h outside its limit", phi);

  assert property (@(posedge clk) disable iff (!rst_n)
      update && !restart_loop && kp_product >= 0 |=> phi >= $past(
      phi
  ))
  else $error("servo loop: phi wrapped downwards");

  assert property (@(posedge clk) disable iff (!rst_n)
      update && !restart_loop && kp_product < 0 |=> phi <= $past(
      phi
  ))
  else $error("servo loop: phi wrapped upwards");

  assert property (@(posedge clk) disable iff (!rst_n)
      update && !restart_loop && ki_product >= 0 |=> freq >= $past(
      freq
  ))
  else $error("servo loop: F wrapped downwards");

  assert property (@(posedge clk) disable iff (!rst_n)
      update && !restart_loop && ki_product < 0 |=> freq <= $past(
      freq
  ))
  else $error("servo loop: F wrapped upwards");

  // Pilot queue
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= 4'(QUEUE_DEPTH))
  else $error("servo loop: pilot queue holds %0d", queue_count);

  assert property (@(posedge clk) disable iff (!rst_n) pop |-> queue_count != '0)
  else $error("servo loop: pop from an empty pilot queue");

  assert property (@(posedge clk) disable iff (!rst_n)
      queue_count + 4'(push_count) - 4'(pop) <= 4'(QUEUE_DEPTH))
  else $error("servo loop: pilot queue overrun");

  // Lock and bundles
  assert property (@(posedge clk) disable iff (!rst_n)
      locked |-> state == SERVO_LOCKED || state == SERVO_HOLDOVER)
  else $error("servo loop: locked in state %s", state.name());

  assert property (@(posedge clk) disable iff (!rst_n) publish |-> !epoch_restart)
  else $error("servo loop: epoch published with a restart");

  assert property (@(posedge clk) disable iff (!rst_n) publish |=> bundle_index == $past(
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
    .update       (stage[2]),
    .restart_loop (stop || take_first || take_handoff),
    .freq         (freq),
    .freq_low     (freq_low),
    .freq_high    (freq_high),
    .phi          (phi),
    .kp_product   (kp_product_late),
    .ki_product   (ki_product_late),
    .queue_count  (queue_count),
    .push_count   (push_count),
    .pop          (pop),
    .publish      (publish_now && !stop && !take_handoff),
    .epoch_restart(take_handoff),
    .pilot_index  (pilot_index),
    .bundle_index (epoch.bundle.pilot_index)
);
