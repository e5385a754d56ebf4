// Start of one input when an epoch comes into use in cycle c0. From six
// cycles ahead it finds the first gate whose time is at or after
// (c0 + 12) x 4096: the time left from the first slot of period r - 1, times
// the reciprocal, gives the slot, which is rounded up onto the pattern and
// may be one gate early. The walker skips such a gate at c0. Gates are
// counted in slots m from slot 0 of period r - 1.
module abq_gate_start #(
    parameter int unsigned REL_W = 46,
    parameter int unsigned STEP_W = 40
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Six cycles ahead of c0
    input logic valid,
    input logic [REL_W-1:0] epoch_time,
    input logic [abq_pkg::PERIOD_W-1:0] period,
    input logic [15:0] recip_top,
    input logic [REL_W-abq_pkg::FINE_W-abq_pkg::EPOCH_FRAC_W-1:0] target,
    input logic [abq_pkg::GATE_OFFSET_W-1:0] offset,
    input logic [3:0] pitch,
    input logic signed [abq_pkg::GATE_DELAY_W-1:0] delay,

    // In the cycle before c0
    output logic start,
    output logic [6:0] start_remaining,
    output logic [REL_W-1:0] start_time,
    output logic signed [3:0] start_period,
    output logic [STEP_W-1:0] start_step,
    output logic [STEP_W+1:0] start_step3
);
  import abq_pkg::*;

  localparam int unsigned FRAC_W = EPOCH_FRAC_W;
  localparam int unsigned CYCLE_LSB = FINE_W + FRAC_W;
  localparam int unsigned PILOT_SHIFT = 8;
  localparam int unsigned LEFT_W = 20;
  localparam int unsigned RECIP_TOP_W = 16;
  localparam int unsigned DIGIT_W = RECIP_TOP_W / 2;
  localparam int unsigned DIGIT_LEFT_PRODUCT_W = LEFT_W + DIGIT_W;
  localparam int unsigned LEFT_PRODUCT_W = LEFT_W + RECIP_TOP_W;
  localparam int unsigned SLOT_SHIFT = PRODUCT_SLOT_LSB - RECIP_TOP_W;
  localparam int unsigned GATE_SLOT_W = 12;
  localparam int unsigned REACH_SLOTS = 1024;
  localparam int unsigned HALF_SLOT_W = GATE_SLOT_W / 2;
  localparam int unsigned SLOT_LEFT_PRODUCT_W = PERIOD_W + HALF_SLOT_W;
  localparam int unsigned STAGES = 5;

  // Time left from slot 0 of period r - 1 to the target
  logic [STAGES-1:0] valid_pipe;
  logic [REL_W-1:0] left_a;
  logic [PERIOD_W-1:0] period_a;
  logic [RECIP_TOP_W-1:0] recip_a;
  logic [GATE_OFFSET_W-1:0] offset_a;
  logic [3:0] pitch_a;

  always_ff @(posedge clk) begin
    left_a <= (REL_W'(target) << CYCLE_LSB) - epoch_time
        + (REL_W'(period) << PILOT_SHIFT) - (REL_W'(signed'(delay)) << FRAC_W);
    period_a <= period;
    recip_a <= recip_top;
    offset_a <= offset & GATE_OFFSET_W'((9'd1 << pitch) - 9'd1);
    pitch_a <= pitch;
  end

  // Slots in the time left: two digit products of the reciprocal's top
  logic [REL_W-1:0] left_b;
  logic [1:0][DIGIT_LEFT_PRODUCT_W-1:0] digit_b;
  logic before_b;
  logic past_b;
  logic [PERIOD_W-1:0] period_b;
  logic [GATE_OFFSET_W-1:0] offset_b;
  logic [3:0] pitch_b;

  always_ff @(posedge clk) begin
    for (int digit = 0; digit < 2; digit++) begin
      digit_b[digit] <= left_a[FRAC_W+:LEFT_W] * recip_a[digit*DIGIT_W+:DIGIT_W];
    end
    before_b <= left_a[REL_W-1];
    past_b <= !left_a[REL_W-1] && left_a[REL_W-2:FRAC_W+LEFT_W] != '0;
    left_b <= left_a;
    period_b <= period_a;
    offset_b <= offset_a;
    pitch_b <= pitch_a;
  end

  logic [REL_W-1:0] left_c;
  logic [GATE_SLOT_W-1:0] slot_c;
  logic before_c;
  logic past_c;
  logic [PERIOD_W-1:0] period_c;
  logic [GATE_OFFSET_W-1:0] offset_c;
  logic [3:0] pitch_c;
  logic [LEFT_PRODUCT_W-1:0] product;

  assign product = LEFT_PRODUCT_W'(digit_b[0]) + (LEFT_PRODUCT_W'(digit_b[1]) << DIGIT_W);

  always_ff @(posedge clk) begin
    slot_c <= GATE_SLOT_W'(product >> SLOT_SHIFT);
    before_c <= before_b;
    past_c <= past_b;
    left_c <= left_b;
    period_c <= period_b;
    offset_c <= offset_b;
    pitch_c <= pitch_b;
  end

  // Round up onto the pattern; the gate's period and its place in it
  logic [REL_W-1:0] left_d;
  logic [GATE_SLOT_W-1:0] slot_d;
  logic [6:0] remaining_d;
  logic signed [3:0] period_num_d;
  logic [PERIOD_W-1:0] period_d;
  logic [STEP_W-1:0] step_d;
  logic [GATE_SLOT_W-1:0] slot_up;
  logic [GATE_SLOT_W-1:0] gate_slot;
  logic [GATE_SLOT_W-1:0] pitch_mask;
  logic [6:0] in_period;

  assign pitch_mask = (GATE_SLOT_W'(1) << pitch_c) - 1'b1;
  assign slot_up = slot_c + pitch_mask - GATE_SLOT_W'(offset_c);
  assign gate_slot = before_c ? GATE_SLOT_W'(offset_c) : (slot_up & ~pitch_mask) + GATE_SLOT_W'(offset_c);
  assign in_period = 7'(gate_slot[PILOT_SHIFT-1:0] >> pitch_c);

  always_ff @(posedge clk) begin
    slot_d <= gate_slot;
    left_d <= left_c;
    period_d <= period_c;
    step_d <= STEP_W'(period_c) << pitch_c;
    if (past_c || gate_slot >= GATE_SLOT_W'(REACH_SLOTS)) begin
      remaining_d  <= '0;
      period_num_d <= 4'sd3;
    end else if (in_period == '0) begin
      remaining_d  <= '0;
      period_num_d <= 4'(gate_slot >> PILOT_SHIFT) - 4'sd1;
    end else begin
      remaining_d  <= 7'(9'd256 >> pitch_c) - in_period;
      period_num_d <= 4'(gate_slot >> PILOT_SHIFT);
    end
  end

  // m x T in two halves
  logic [REL_W-1:0] left_e;
  logic [1:0][SLOT_LEFT_PRODUCT_W-1:0] slot_part_e;
  logic [6:0] remaining_e;
  logic signed [3:0] period_num_e;
  logic [STEP_W-1:0] step_e;
  logic [STEP_W+1:0] step3_e;

  always_ff @(posedge clk) begin
    for (int half = 0; half < 2; half++) begin
      slot_part_e[half] <= SLOT_LEFT_PRODUCT_W'(period_d)
          * SLOT_LEFT_PRODUCT_W'(slot_d[half*HALF_SLOT_W+:HALF_SLOT_W]);
    end
    left_e <= left_d;
    remaining_e <= remaining_d;
    period_num_e <= period_num_d;
    step_e <= step_d;
    step3_e <= (STEP_W + 2)'(step_d) + ((STEP_W + 2)'(step_d) << 1);
  end

  // The gate's time less the target
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[STAGES-2:0], valid};
    end
  end

  assign start = valid_pipe[STAGES-1];
  assign start_remaining = remaining_e;
  assign start_period = period_num_e;
  assign start_step = step_e;
  assign start_step3 = step3_e;
  assign start_time = REL_W'(slot_part_e[0]) + (REL_W'(slot_part_e[1]) << HALF_SLOT_W) - left_e;

endmodule
