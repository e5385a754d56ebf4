// Active pilot and the offsets of both pilots. A switch is made only at a
// decision of the loop that keeps lock, to a standby that is QUALIFIED after
// that decision's measurement: automatically after SWITCH_MISSES decisions
// in a row without an active candidate, or on a request from the register
// file, which is refused at once outside LOCKED and HOLDOVER. A rebase
// zeroes the active offset and moves the other by it, and a start, a
// hand-off or a COAST recovery names the active pilot with offset 0.
module abq_servo_switch (
    input logic clk,
    input logic rst_n,

    // Register file
    input logic                                select,
    input logic                                protect,
    input logic                                auto_switch,
    input logic                                switch_request,
    input logic [abq_pkg::SWITCH_MISSES_W-1:0] switch_misses,

    // Loop
    input abq_pkg::servo_state_e                               state,
    input logic                                                clear,
    input logic                                                start,
    input logic                                                handoff,
    input logic                                                handoff_pilot,
    input logic                                                decide,
    input logic                                                lose_lock,
    input logic                                                rebase,
    input logic                                                recover,
    input logic                                                recover_other,
    input logic                                                active_found,
    input logic                  [abq_pkg::PILOT_OFFSET_W+1:0] pilot_period,

    // Standby
    input logic                                      qualified,
    input logic                                      seed_write,
    input logic                                      mean_write,
    input logic signed [abq_pkg::PILOT_OFFSET_W+1:0] write_value,

    output logic                                      active,
    output logic                                      switch_now,
    output logic                                      release_standby,
    output logic signed [abq_pkg::PILOT_OFFSET_W+1:0] offset_active,
    output logic signed [abq_pkg::PILOT_OFFSET_W+1:0] offset_other,
    output logic signed [abq_pkg::PILOT_OFFSET_W+1:0] offset_a,
    output logic signed [abq_pkg::PILOT_OFFSET_W+1:0] offset_b,
    output logic                                      active_load,
    output logic                                      switch_pulse,
    output logic                                      refused_pulse,
    output logic        [                       31:0] switch_count
);
  import abq_pkg::*;

  localparam int unsigned D_W = PILOT_OFFSET_W + 2;

  logic running;
  logic [SWITCH_MISSES_W-1:0] misses_in_effect;
  logic [SWITCH_MISSES_W-1:0] active_misses;
  logic request_pending;
  logic auto_due;
  logic refuse_now;
  logic mean_pilot;
  logic rebase_step;
  logic signed [D_W:0] rebase_moved;
  logic signed [D_W-1:0] offset_pilot[NUM_PILOTS];

  assign running = state == SERVO_LOCKED || state == SERVO_HOLDOVER;

  always_ff @(posedge clk) begin
    misses_in_effect <= switch_misses < SWITCH_MISSES_W'(SWITCH_MISSES_FLOOR)
        ? SWITCH_MISSES_W'(SWITCH_MISSES_FLOOR) : switch_misses;
  end

  // Switch at a decision
  assign auto_due = auto_switch && protect && !active_found
      && {1'b0, active_misses} + 1'b1 >= {1'b0, misses_in_effect};
  assign switch_now = decide && running && !lose_lock && qualified && (request_pending || auto_due)
      && !(clear || start || handoff);
  assign refuse_now = switch_request && !running || decide && request_pending && !switch_now;

  always_ff @(posedge clk) begin
    if (!rst_n || clear || start || handoff) begin
      active_misses <= '0;
    end else if (decide) begin
      active_misses <= !running || active_found || switch_now ? '0
          : active_misses == '1 ? active_misses : active_misses + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_pending <= 1'b0;
      refused_pulse   <= 1'b0;
    end else begin
      refused_pulse <= refuse_now || request_pending && (clear || start || handoff);
      // A request that meets a decision waits for the next one, since
      // this decision judges only what was pending before it
      if (clear || start || handoff) begin
        request_pending <= 1'b0;
      end else if (switch_request && running) begin
        request_pending <= 1'b1;
      end else if (decide) begin
        request_pending <= 1'b0;
      end
    end
  end

  // Active pilot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      active_load <= 1'b0;
      switch_pulse <= 1'b0;
      release_standby <= 1'b0;
      switch_count <= '0;
    end else begin
      active_load <= start || handoff || switch_now || recover;
      switch_pulse <= switch_now;
      release_standby <= switch_now;
      if (switch_now && switch_count != '1) begin
        switch_count <= switch_count + 1'b1;
      end
      if (handoff) begin
        active <= handoff_pilot;
      end else if (start || state == SERVO_IDLE) begin
        active <= select;
      end else if (switch_now || recover_other) begin
        active <= !active;
      end
    end
  end

  // Offsets. A measurement is written to the pilot that was the standby at
  // its decision, which is the new active pilot after a switch.
  always_ff @(posedge clk) begin
    if (decide) begin
      mean_pilot <= !active;
    end
    if (!rst_n || clear || start || handoff) begin
      rebase_step <= 1'b0;
    end else begin
      rebase_step <= decide && rebase;
    end
    if (decide) begin
      rebase_moved <= (D_W + 1)'(offset_other) - (D_W + 1)'(offset_active);
    end
  end

  always_ff @(posedge clk) begin
    for (int pilot = 0; pilot < NUM_PILOTS; pilot++) begin
      if (!rst_n || clear || start || handoff) begin
        offset_pilot[pilot] <= '0;
      end else if (rebase_step) begin
        offset_pilot[pilot] <= active == 1'(pilot) ? '0 : wrap(rebase_moved, pilot_period);
      end else if (recover && (active ^ recover_other) == 1'(pilot)) begin
        offset_pilot[pilot] <= '0;
      end else if (seed_write && active != 1'(pilot) || mean_write && mean_pilot == 1'(pilot)) begin
        offset_pilot[pilot] <= write_value;
      end
    end
  end

  function automatic logic signed [D_W-1:0] wrap(input logic signed [D_W:0] value,
                                                 input logic [D_W-1:0] period);
    logic signed [D_W+1:0] full;
    logic signed [D_W+1:0] half_high;
    logic signed [D_W+1:0] wide;
    full = $signed({2'b00, period});
    half_high = $signed({3'b000, period[D_W-1:1]});
    wide = (D_W + 2)'(value);
    if (wide >= half_high) begin
      return D_W'(wide - full);
    end
    if (wide < -half_high) begin
      return D_W'(wide + full);
    end
    return D_W'(wide);
  endfunction

  assign offset_a = offset_pilot[0];
  assign offset_b = offset_pilot[1];
  assign offset_active = active ? offset_pilot[1] : offset_pilot[0];
  assign offset_other = active ? offset_pilot[0] : offset_pilot[1];

endmodule
