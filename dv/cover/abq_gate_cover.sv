// Cover points of the gate generator: gates per cycle, drops, holds, skips,
// settings in use, switches and the ways a run stops
module abq_gate_cover
  import abq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic running,
    input logic enable,
    input logic restart,
    input logic jump,
    input logic reach_stop,
    input logic start_abort,
    input logic handle,
    input logic [NUM_DATA_INPUTS-1:0] switched,
    input logic [NUM_DATA_INPUTS-1:0] skipping,
    input logic [GATE_PITCH_W-1:0] pitch_log2,
    input logic [GATE_HOLDOFF_W-1:0] holdoff,
    input logic [NUM_DATA_INPUTS-1:0] mask,
    input logic signed [NUM_DATA_INPUTS-1:0][GATE_DELAY_W-1:0] delay,
    input logic [NUM_DATA_INPUTS-1:0][GATE_KINDS-1:0][1:0] events,
    input logic [NUM_DATA_INPUTS-1:0][GATE_WIDTH_W-1:0] gate_width
);

  localparam int unsigned KIND_GATES = 0;
  localparam int unsigned KIND_HELD = 1;
  localparam int unsigned KIND_LATE = 2;
  localparam int unsigned KIND_SKIPPED = 3;

  typedef enum logic [2:0] {
    STOP_DISABLE,
    STOP_RESTART,
    STOP_LOAD,
    STOP_REACH,
    STOP_REACH_AT_START
  } stop_e;

  // Per input and cycle: gates on the port, held, dropped and skipped
  covergroup input_cycle_cg with function sample (int input_id, logic [1:0] gates,
                                                   logic [1:0] held, logic [1:0] late,
                                                   logic [1:0] skipped);
    cp_input: coverpoint input_id {bins input_id[] = {[0 : NUM_DATA_INPUTS - 1]};}
    cp_gates: coverpoint gates {bins one = {1}; bins two = {2};}
    cp_held: coverpoint held {bins one = {1}; bins two = {2};}
    cp_late: coverpoint late {bins some = {[1 : 3]};}
    cp_skipped: coverpoint skipped {bins one = {1}; bins three = {3};}
    cp_input_gates: cross cp_input, cp_gates;
  endgroup

  // Settings in use while gates run
  covergroup settings_cg with function sample (logic [GATE_PITCH_W-1:0] pitch,
                                               logic holdoff_on, logic delay_negative,
                                               logic delay_positive, logic some_masked);
    cp_pitch: coverpoint pitch {
      bins pitch[] = {[GATE_PITCH_MIN : GATE_PITCH_MAX]};
    }
    cp_holdoff: coverpoint holdoff_on;
    cp_delay_negative: coverpoint delay_negative {bins yes = {1'b1};}
    cp_delay_positive: coverpoint delay_positive {bins yes = {1'b1};}
    cp_masked: coverpoint some_masked {bins yes = {1'b1};}
  endgroup

  // How a run of gates ends
  covergroup stop_cg with function sample (stop_e reason);
    cp_reason: coverpoint reason {
      bins disable_run = {STOP_DISABLE};
      bins restart_run = {STOP_RESTART};
      bins load_run = {STOP_LOAD};
      bins reach_run = {STOP_REACH};
      bins reach_start = {STOP_REACH_AT_START};
    }
  endgroup

  // A switch: at a boundary alone, or while a skip phase is still open
  covergroup switch_cg with function sample (logic phase_open);
    cp_phase: coverpoint phase_open {bins fresh = {1'b0}; bins still_skipping = {1'b1};}
  endgroup

  // A width taken up with a gate
  covergroup width_cg with function sample (logic nonzero);
    cp_change: coverpoint nonzero {bins to_zero = {1'b0}; bins to_width = {1'b1};}
  endgroup

  input_cycle_cg input_cycle = new();
  settings_cg settings = new();
  stop_cg stop = new();
  width_cg width = new();
  switch_cg switch_point = new();

  logic [NUM_DATA_INPUTS-1:0][GATE_WIDTH_W-1:0] last_width;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_width <= '0;
    end else begin
      for (int i = 0; i < NUM_DATA_INPUTS; i++) begin
        if (events[i] != '0) begin
          input_cycle.sample(i, events[i][KIND_GATES], events[i][KIND_HELD],
                             events[i][KIND_LATE], events[i][KIND_SKIPPED]);
        end
        if (gate_width[i] != last_width[i]) width.sample(gate_width[i] != '0);
        if (handle && switched[i]) switch_point.sample(skipping[i]);
      end
      last_width <= gate_width;

      if (running) begin
        logic negative;
        logic positive;
        negative = 1'b0;
        positive = 1'b0;
        for (int i = 0; i < NUM_DATA_INPUTS; i++) begin
          negative |= $signed(delay[i]) < 0;
          positive |= $signed(delay[i]) > 0;
        end
        settings.sample(pitch_log2, holdoff != '0, negative, positive, mask != '1);
        if (!enable) stop.sample(STOP_DISABLE);
        else if (restart) stop.sample(STOP_RESTART);
        else if (jump) stop.sample(STOP_LOAD);
        else if (reach_stop) stop.sample(STOP_REACH);
      end
      if (start_abort) stop.sample(STOP_REACH_AT_START);
    end
  end

endmodule

bind abq_gate_gen abq_gate_cover u_gate_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .running   (running),
    .enable    (enable_q),
    .restart   (epoch.restart),
    .jump      (jump),
    .reach_stop(reach_stop),
    .start_abort(start_abort),
    .handle    (handle),
    .switched  (switched),
    .skipping  (skipping),
    .pitch_log2(ctl.pitch_log2),
    .holdoff   (ctl.holdoff),
    .mask      (ctl.mask),
    .delay     (ctl.delay),
    .events    (events),
    .gate_width(gate_width)
);
