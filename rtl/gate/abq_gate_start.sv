// Start of one input when an epoch comes into use in cycle c0. From seven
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

    // Seven cycles ahead of c0
    input logic valid,
    input logic [REL_W-1:0] epoch_time,
    input logic [abq_pkg::PERIOD_W-1:0] period,
    input logic [15:0] recip_top,
    input logic [REL_W-abq_pkg::FINE_W-abq_pkg::EPOCH_FRAC_W-1:0] target,

    // Six cycles ahead of c0, as seen in c0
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
  localparam int unsigned STAGES = 6;

  // Epoch part of the time left, a cycle before the settings
  logic [STAGES-1:0] valid_pipe;
  logic [REL_W-1:0] base_0;
  logic [PERIOD_W-1:0] period_0;
  logic [RECIP_TOP_W-1:0] recip_0;

  always_ff @(posedge clk) begin
    base_0 <= (REL_W'(target) << CYCLE_LSB) - epoch_time + (REL_W'(period) << PILOT_SHIFT);
    period_0 <= period;
    recip_0 <= recip_top;
  end

  // Time left from slot 0 of period r - 1 to the target
  logic [REL_W-1:0] left_a;
  logic [PERIOD_W-1:0] period_a;
  logic [RECIP_TOP_W-1:0] recip_a;
  logic [GATE_OFFSET_W-1:0] offset_a;
  logic [3:0] pitch_a;

  always_ff @(posedge clk) begin
    left_a <= base_0 - (REL_W'(signed'(delay)) << FRAC_W);
    period_a <= period_0;
    recip_a <= recip_0;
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

  // Slot, rounded up onto the pattern; the gate's period and its place in it
  logic [REL_W-1:0] left_d;
  logic [GATE_SLOT_W-1:0] slot_d;
  logic [6:0] remaining_d;
  logic signed [3:0] period_num_d;
  logic [PERIOD_W-1:0] period_d;
  logic [PERIOD_W+1:0] period3_d;
  logic [STEP_W-1:0] step_d;
  logic [LEFT_PRODUCT_W-1:0] product;
  logic [GATE_SLOT_W-1:0] slot_c;
  logic [GATE_SLOT_W-1:0] slot_up;
  logic [GATE_SLOT_W-1:0] gate_slot;
  logic [GATE_SLOT_W-1:0] pitch_mask;
  logic [6:0] in_period;

  assign product = LEFT_PRODUCT_W'(digit_b[0]) + (LEFT_PRODUCT_W'(digit_b[1]) << DIGIT_W);
  assign slot_c = GATE_SLOT_W'(product >> SLOT_SHIFT);
  assign pitch_mask = (GATE_SLOT_W'(1) << pitch_b) - 1'b1;
  assign slot_up = slot_c + pitch_mask - GATE_SLOT_W'(offset_b);
  assign gate_slot = before_b ? GATE_SLOT_W'(offset_b) : (slot_up & ~pitch_mask) + GATE_SLOT_W'(offset_b);
  assign in_period = 7'(gate_slot[PILOT_SHIFT-1:0] >> pitch_b);

  always_ff @(posedge clk) begin
    slot_d <= gate_slot;
    left_d <= left_b;
    period_d <= period_b;
    period3_d <= (PERIOD_W + 2)'(period_b) + ((PERIOD_W + 2)'(period_b) << 1);
    step_d <= STEP_W'(period_b) << pitch_b;
    if (past_b || gate_slot >= GATE_SLOT_W'(REACH_SLOTS)) begin
      remaining_d  <= '0;
      period_num_d <= 4'sd3;
    end else if (in_period == '0) begin
      remaining_d  <= '0;
      period_num_d <= 4'(gate_slot >> PILOT_SHIFT) - 4'sd1;
    end else begin
      remaining_d  <= 7'(9'd256 >> pitch_b) - in_period;
      period_num_d <= 4'(gate_slot >> PILOT_SHIFT);
    end
  end

  // m x T in two halves, each from three base-4 digits of m. Three times the
  // slot period is registered a stage ahead, so each half adds only three
  // rows.
  localparam int unsigned SLOT_DIGITS = HALF_SLOT_W / 2;

  function automatic logic [SLOT_LEFT_PRODUCT_W-1:0] multiple(input logic [1:0] digit,
                                                              input logic [PERIOD_W-1:0] once,
                                                              input logic [PERIOD_W+1:0] thrice);
    case (digit)
      2'd0: return '0;
      2'd1: return SLOT_LEFT_PRODUCT_W'(once);
      2'd2: return SLOT_LEFT_PRODUCT_W'(once) << 1;
      default: return SLOT_LEFT_PRODUCT_W'(thrice);
    endcase
  endfunction

  logic [REL_W-1:0] left_e;
  logic [1:0][SLOT_LEFT_PRODUCT_W-1:0] slot_part_e;
  logic [6:0] remaining_e;
  logic signed [3:0] period_num_e;
  logic [STEP_W-1:0] step_e;
  logic [STEP_W+1:0] step3_e;

  always_ff @(posedge clk) begin
    for (int half = 0; half < 2; half++) begin
      logic [SLOT_LEFT_PRODUCT_W-1:0] rows;
      rows = '0;
      for (int digit = 0; digit < SLOT_DIGITS; digit++) begin
        rows = rows + (multiple(slot_d[half*HALF_SLOT_W+digit*2+:2], period_d, period3_d)
            << (2 * digit));
      end
      slot_part_e[half] <= rows;
    end
    left_e <= left_d;
    remaining_e <= remaining_d;
    period_num_e <= period_num_d;
    step_e <= step_d;
    step3_e <= (STEP_W + 2)'(step_d) + ((STEP_W + 2)'(step_d) << 1);
  end

  // The gate's time less the target, registered for the walker
  logic [REL_W-1:0] time_f;
  logic [6:0] remaining_f;
  logic signed [3:0] period_num_f;
  logic [STEP_W-1:0] step_f;
  logic [STEP_W+1:0] step3_f;

  always_ff @(posedge clk) begin
    time_f <= REL_W'(slot_part_e[0]) + (REL_W'(slot_part_e[1]) << HALF_SLOT_W) - left_e;
    remaining_f <= remaining_e;
    period_num_f <= period_num_e;
    step_f <= step_e;
    step3_f <= step3_e;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[STAGES-2:0], valid};
    end
  end

  assign start = valid_pipe[STAGES-1];
  assign start_remaining = remaining_f;
  assign start_period = period_num_f;
  assign start_step = step_f;
  assign start_step3 = step3_f;
  assign start_time = time_f;

endmodule
