// Cover points of the servo states as the epochs carry them
module abq_servo_cover
  import abq_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           publish,
    input logic           restart,
    input servo_state_e   state
);

  covergroup state_cg with function sample (servo_state_e previous, servo_state_e current);
    cp_state: coverpoint current {
      bins open_loop = {SERVO_OPEN_LOOP};
      bins pull_in = {SERVO_PULL_IN};
      bins locked = {SERVO_LOCKED};
      bins holdover = {SERVO_HOLDOVER};
      bins coast = {SERVO_COAST};
    }
    cp_step: coverpoint {previous, current} {
      bins pull_in_to_locked = {{SERVO_PULL_IN, SERVO_LOCKED}};
      bins locked_to_holdover = {{SERVO_LOCKED, SERVO_HOLDOVER}};
      bins holdover_to_locked = {{SERVO_HOLDOVER, SERVO_LOCKED}};
      bins holdover_to_coast = {{SERVO_HOLDOVER, SERVO_COAST}};
      bins coast_to_pull_in = {{SERVO_COAST, SERVO_PULL_IN}};
      bins locked_to_pull_in = {{SERVO_LOCKED, SERVO_PULL_IN}};
    }
  endgroup

  state_cg states = new();

  servo_state_e last_state;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      last_state <= SERVO_IDLE;
    end else if (publish) begin
      states.sample(last_state, state);
      last_state <= state;
    end
  end

endmodule

bind abq_servo abq_servo_cover u_servo_cover (
    .clk    (clk),
    .rst_n  (rst_n),
    .publish(epoch.publish),
    .restart(epoch.restart),
    .state  (epoch.bundle.state)
);
