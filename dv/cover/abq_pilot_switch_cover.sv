// Cover points of the second pilot: switches, the standby detector and refusals
module abq_pilot_switch_cover
  import abq_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input servo_state_e                        state,
    input logic                                switch_request,
    input logic                                switch_pulse,
    input logic                                switch_refused_pulse,
    input logic                                pilot_active,
    input logic                                pilot_active_load,
    input standby_state_e                      standby_state,
    input logic signed [PILOT_OFFSET_W-1:0]    offset_a,
    input logic signed [PILOT_OFFSET_W-1:0]    offset_b
);

  // Half the nominal pilot period and 1 ns, in 1/256 fine unit
  localparam int HALF_PERIOD = 20615844;
  localparam int ONE_NS = 402688;

  typedef enum logic [1:0] {
    OFFSET_ZERO,
    OFFSET_MIDDLE,
    OFFSET_NEAR_PLUS,
    OFFSET_NEAR_MINUS
  } offset_zone_e;

  function automatic offset_zone_e zone(input logic signed [PILOT_OFFSET_W-1:0] offset);
    if (offset > -ONE_NS && offset < ONE_NS) return OFFSET_ZERO;
    if (offset >= HALF_PERIOD - ONE_NS) return OFFSET_NEAR_PLUS;
    if (offset <= -(HALF_PERIOD - ONE_NS)) return OFFSET_NEAR_MINUS;
    return OFFSET_MIDDLE;
  endfunction

  covergroup switch_cg with function sample (logic manual, logic to_b, offset_zone_e where);
    cp_cause: coverpoint manual {
      bins by_hardware = {1'b0};
      bins by_request = {1'b1};
    }
    cp_direction: coverpoint to_b {
      bins to_a = {1'b0};
      bins to_b = {1'b1};
    }
    cp_offset: coverpoint where {
      bins zero = {OFFSET_ZERO};
      bins middle = {OFFSET_MIDDLE};
      bins near_plus = {OFFSET_NEAR_PLUS};
      bins near_minus = {OFFSET_NEAR_MINUS};
    }
  endgroup

  covergroup standby_cg with function sample (standby_state_e previous, standby_state_e current);
    cp_state: coverpoint current {
      bins absent = {STANDBY_ABSENT};
      bins seeding = {STANDBY_SEEDING};
      bins qualified = {STANDBY_QUALIFIED};
    }
    cp_step: coverpoint {previous, current} {
      bins seeded = {{STANDBY_ABSENT, STANDBY_SEEDING}};
      bins qualified = {{STANDBY_SEEDING, STANDBY_QUALIFIED}};
      bins lost_seeding = {{STANDBY_SEEDING, STANDBY_ABSENT}};
      bins lost_qualified = {{STANDBY_QUALIFIED, STANDBY_ABSENT}};
    }
  endgroup

  covergroup refusal_cg with function sample (standby_state_e standby, logic loop_on);
    cp_standby: coverpoint standby iff (loop_on) {
      bins absent = {STANDBY_ABSENT};
      bins seeding = {STANDBY_SEEDING};
    }
    cp_loop: coverpoint loop_on {
      bins loop_off = {1'b0};
      bins loop_on = {1'b1};
    }
  endgroup

  covergroup recovery_cg with function sample (logic to_b);
    cp_pilot: coverpoint to_b {
      bins coast_to_a = {1'b0};
      bins coast_to_b = {1'b1};
    }
  endgroup

  switch_cg switches = new();
  standby_cg standbys = new();
  refusal_cg refusals = new();
  recovery_cg recoveries = new();

  logic request_pending;
  logic active_before;
  standby_state_e standby_before;
  logic loop_on;

  assign loop_on = state == SERVO_LOCKED || state == SERVO_HOLDOVER;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_pending <= 1'b0;
      active_before <= 1'b0;
      standby_before <= STANDBY_ABSENT;
    end else begin
      if (switch_pulse) begin
        switches.sample(request_pending, !active_before,
                        zone(active_before ? offset_a : offset_b));
      end
      if (switch_refused_pulse) refusals.sample(standby_state, loop_on);
      if (pilot_active_load && !switch_pulse && pilot_active != active_before) begin
        recoveries.sample(pilot_active);
      end
      if (standby_state != standby_before) standbys.sample(standby_before, standby_state);

      if (switch_request) request_pending <= 1'b1;
      else if (switch_pulse || switch_refused_pulse) request_pending <= 1'b0;
      active_before <= pilot_active;
      standby_before <= standby_state;
    end
  end

endmodule

bind abq_servo abq_pilot_switch_cover u_pilot_switch_cover (
    .clk                 (clk),
    .rst_n               (rst_n),
    .state               (epoch.bundle.state),
    .switch_request      (ctl.switch_request),
    .switch_pulse        (ctl.switch_pulse),
    .switch_refused_pulse(ctl.switch_refused_pulse),
    .pilot_active        (ctl.pilot_active),
    .pilot_active_load   (ctl.pilot_active_load),
    .standby_state       (ctl.standby_state),
    .offset_a            (ctl.offset_a),
    .offset_b            (ctl.offset_b)
);
