// Shared precompute of the gate generator. For the cycle five cycles after
// its inputs it gives the time of gate x of the progression that starts at
// the first gate of period r + a, for a = -1 to 2 and x = 0 to 3, relative to
// (count + 12) x 4096 and without the per-input delay. The inputs are the
// epoch that will be in use then and the pattern that will be seen then. For
// the cycle after the one of its outputs' last stage, it also places a
// walker's candidates past its locked period: for the f-th candidate from the
// boundary, the periods it lies beyond the first one, its gate in the
// progression and the gates left from it to the end of its period. The
// walkers register those places with their own state.
module abq_gate_table #(
    parameter int unsigned REL_W = 46,
    parameter int unsigned STEP_W = 40
) (
    input logic clk,

    // Five cycles ahead of use
    input logic [REL_W-1:0] epoch_time,
    input logic [abq_pkg::PERIOD_W-1:0] period,
    input logic [REL_W-abq_pkg::FINE_W-abq_pkg::EPOCH_FRAC_W-1:0] target,
    input logic [abq_pkg::GATE_OFFSET_W-1:0] offset,
    input logic [3:0] pitch,

    // In the cycle of use
    output logic [3:0][3:0][REL_W-1:0] table_time,
    output logic [STEP_W-1:0] step,
    output logic [STEP_W+1:0] step3,

    // Places for the cycle of use, a cycle ahead
    output logic [3:0][1:0] place_across,
    output logic [3:0][1:0] place_index,
    output logic [3:0] place_first,
    output logic [3:0][6:0] place_left
);
  import abq_pkg::*;

  localparam int unsigned FRAC_W = EPOCH_FRAC_W;
  localparam int unsigned CYCLE_LSB = FINE_W + FRAC_W;
  localparam int unsigned PILOT_SHIFT = 8;
  localparam int unsigned HALF_W = GATE_OFFSET_W / 2;
  localparam int unsigned PART_W = PERIOD_W + HALF_W;

  // Epoch less the target, slot offset and pitch
  logic [REL_W-1:0] lead_a;
  logic [PERIOD_W-1:0] period_a;
  logic [GATE_OFFSET_W-1:0] offset_a;
  logic [3:0] pitch_a;

  always_ff @(posedge clk) begin
    lead_a <= epoch_time - (REL_W'(target) << CYCLE_LSB);
    period_a <= period;
    offset_a <= offset & GATE_OFFSET_W'((9'd1 << pitch) - 9'd1);
    pitch_a <= pitch;
  end

  // OFFSET x T in two halves, and the step N x T
  logic [REL_W-1:0] lead_b;
  logic [PART_W-1:0] part_low;
  logic [PART_W-1:0] part_high;
  logic [PERIOD_W-1:0] period_b;
  logic [STEP_W-1:0] step_b;
  logic [3:0] pitch_b;

  always_ff @(posedge clk) begin
    lead_b <= lead_a;
    part_low <= PART_W'(period_a) * PART_W'(offset_a[HALF_W-1:0]);
    part_high <= PART_W'(period_a) * PART_W'(offset_a[GATE_OFFSET_W-1:HALF_W]);
    period_b <= period_a;
    step_b <= STEP_W'(period_a) << pitch_a;
    pitch_b <= pitch_a;
  end

  // First gate of period r
  logic [REL_W-1:0] base_c;
  logic [REL_W-1:0] pilot_c;
  logic [STEP_W-1:0] step_c;
  logic [STEP_W+1:0] step3_c;
  logic [3:0] pitch_c;

  always_ff @(posedge clk) begin
    base_c <= lead_b + REL_W'(part_low) + (REL_W'(part_high) << HALF_W);
    pilot_c <= REL_W'(period_b) << PILOT_SHIFT;
    step_c <= step_b;
    step3_c <= (STEP_W + 2)'(step_b) + ((STEP_W + 2)'(step_b) << 1);
    pitch_c <= pitch_b;
  end

  // First gates of periods r - 1 to r + 2
  logic [3:0][REL_W-1:0] row_d;
  logic [STEP_W-1:0] step_d;
  logic [STEP_W+1:0] step3_d;
  logic [3:0] pitch_d;

  always_ff @(posedge clk) begin
    row_d[0] <= base_c - pilot_c;
    row_d[1] <= base_c;
    row_d[2] <= base_c + pilot_c;
    row_d[3] <= base_c + (pilot_c << 1);
    step_d <= step_c;
    step3_d <= step3_c;
    pitch_d <= pitch_c;
  end

  // Progressions
  always_ff @(posedge clk) begin
    for (int row = 0; row < 4; row++) begin
      table_time[row][0] <= row_d[row];
      table_time[row][1] <= row_d[row] + REL_W'(step_d);
      table_time[row][2] <= row_d[row] + (REL_W'(step_d) << 1);
      table_time[row][3] <= row_d[row] + REL_W'(step3_d);
    end
    step <= step_d;
    step3 <= step3_d;
  end

  // Places of the candidates past a boundary. Only N = 128 and 256 have
  // fewer than four gates a period, so only they cross a second boundary.
  always_comb begin
    for (int from_boundary = 0; from_boundary < 4; from_boundary++) begin
      logic [1:0] across;
      logic [1:0] index;
      case (pitch_d)
        4'd7: begin
          across = 2'(from_boundary >> 1);
          index  = 2'(from_boundary & 1);
        end
        4'd8: begin
          across = 2'(from_boundary);
          index  = '0;
        end
        default: begin
          across = '0;
          index  = 2'(from_boundary);
        end
      endcase
      place_across[from_boundary] = across;
      place_index[from_boundary] = index;
      place_first[from_boundary] = index == '0;
      place_left[from_boundary] = 7'(9'd256 >> pitch_d) - 7'(index);
    end
  end

endmodule
