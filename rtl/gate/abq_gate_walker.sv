// Gate walker of one data input. It holds the next gate of the locked pilot
// period as a time relative to (count + 12) x 4096 in 24.22 fixed point, and
// reads the first gates of later periods from the shared table, which the
// precompute refreshes every cycle for the epoch and settings in use. Each
// cycle it looks at four candidates and handles up to three in order: a
// candidate waits, is dropped as LATE or is taken for the cycle four ahead.
module abq_gate_walker #(
    parameter int unsigned REL_W = 46,
    parameter int unsigned STEP_W = 40
) (
    input logic clk,
    input logic rst_n,

    // Handling and start
    input logic handle,
    input logic start,
    input logic [6:0] start_remaining,
    input logic [REL_W-1:0] start_time,
    input logic signed [3:0] start_period,
    input logic [STEP_W-1:0] start_step,
    input logic [STEP_W+1:0] start_step3,
    input logic start_mask,
    input logic [abq_pkg::GATE_GAP_W:0] start_gap,
    input logic [abq_pkg::GATE_WIDTH_W-1:0] start_width,

    // Epoch and settings in use and seen in this cycle
    input logic epoch_next,
    input logic [3:0][3:0][REL_W-1:0] table_time,
    input logic [STEP_W-1:0] step,
    input logic [STEP_W+1:0] step3,
    input logic [3:0] pitch,
    input logic mask,
    input logic [abq_pkg::GATE_GAP_W:0] gap,
    input logic [abq_pkg::GATE_WIDTH_W-1:0] width,
    input logic signed [abq_pkg::GATE_DELAY_W-1:0] delay,

    // Gates taken for the cycle four ahead, the earlier in slot 0
    output logic [abq_pkg::GATES_PER_CYCLE-1:0] take_valid,
    output logic [abq_pkg::GATES_PER_CYCLE-1:0][abq_pkg::FINE_W-1:0] take_code,
    output logic [abq_pkg::GATES_PER_CYCLE-1:0][abq_pkg::GATE_WIDTH_W-1:0] take_width,
    output logic [1:0] late_count,

    // Handled candidates and which of them were taken
    output logic [1:0] handled,
    output logic [2:0] taken_candidates
);
  import abq_pkg::*;

  localparam int unsigned FRAC_W = EPOCH_FRAC_W;
  localparam int unsigned INT_W = REL_W - FRAC_W;
  localparam int unsigned CANDIDATES = 4;
  localparam int unsigned HANDLE_MAX = 3;
  localparam int unsigned CYCLE_LSB = FINE_W + FRAC_W;
  localparam int unsigned PREV_W = 19;
  localparam logic signed [INT_W-1:0] CYCLE_FINE = INT_W'(1 << FINE_W);
  localparam logic signed [PREV_W-1:0] PREV_OLDEST = -PREV_W'(1 << (PREV_W - 2));
  localparam logic signed [REL_W-1:0] STALE_TIME = -REL_W'(1) <<< (REL_W - 2);
  localparam logic [REL_W-1:0] CYCLE_FIXED = REL_W'(1) << CYCLE_LSB;
  localparam logic signed [3:0] PERIOD_LOW = -4'sd8;

  typedef enum logic [1:0] {
    CLASS_WAIT,
    CLASS_LATE,
    CLASS_DUE
  } class_e;

  // State
  logic [6:0] remaining;
  logic [REL_W-1:0] time_q;
  logic [STEP_W-1:0] step_q;
  logic [STEP_W+1:0] step3_q;
  logic mask_q;
  logic [GATE_GAP_W:0] gap_q;
  logic [GATE_WIDTH_W-1:0] width_q;
  logic signed [3:0] period_q;
  logic signed [PREV_W-1:0] prev_q;
  logic prev_valid;
  logic skip_q;

  // Candidates
  logic [CANDIDATES-1:0] locked;
  logic [CANDIDATES-1:0][REL_W-1:0] operand_a;
  logic [CANDIDATES-1:0][REL_W-1:0] operand_b;
  logic [CANDIDATES-1:0][REL_W-1:0] next_time;
  logic [CANDIDATES-1:0] fraction_carry;
  logic [CANDIDATES-1:0][INT_W-1:0] fine_a;
  logic [CANDIDATES-1:0][INT_W-1:0] fine_b;
  logic [CANDIDATES-1:0][INT_W-1:0] fine_time;
  logic [CANDIDATES-1:0] first;
  logic [CANDIDATES-1:0] stale;
  logic [CANDIDATES-1:0] beyond;
  logic [CANDIDATES-1:0][1:0] in_period;
  logic signed [CANDIDATES-1:0][3:0] period_of;
  logic [CANDIDATES-1:0] cand_mask;
  logic [CANDIDATES-1:0][GATE_GAP_W:0] cand_gap;
  logic [CANDIDATES-1:0][GATE_WIDTH_W-1:0] cand_width;
  class_e [CANDIDATES-1:0] cand_class;
  logic [6:0] period_gates;

  // Gap checks against the previous gate kept and between candidates
  logic [HANDLE_MAX-1:0] gap_ok_prev;
  logic [HANDLE_MAX-1:0][HANDLE_MAX-1:0] gap_ok_pair;

  // Decisions
  logic [HANDLE_MAX-1:0] taken;
  logic [1:0] count_handled;
  logic [1:0] count_late;
  logic any_taken;
  logic [1:0] last_taken;

  assign period_gates = 7'(9'd256 >> pitch);

  // Candidate k is gate k of the locked period while k < remaining, and
  // otherwise gate k - remaining of the progression from the first gate of
  // the next period under the epoch and settings of this cycle
  always_comb begin
    for (int k = 0; k < CANDIDATES; k++) begin
      logic [1:0] offset;
      logic [1:0] across;
      logic signed [3:0] period;
      logic [1:0] row;

      locked[k] = 7'(k) < remaining;
      offset = 2'(k - int'(remaining));
      across = 2'(offset >> (4'(GATE_PITCH_MAX) - pitch));
      in_period[k] = 2'(offset & 2'(period_gates - 1'b1));
      period = period_q + 4'(across);
      period_of[k] = period;
      stale[k] = !locked[k] && period < -4'sd1;
      beyond[k] = !locked[k] && period > 4'sd2;
      first[k] = !locked[k] && in_period[k] == '0;
      row = 2'(period + 4'sd1);

      if (locked[k]) begin
        operand_a[k] = time_q;
        case (k)
          0: operand_b[k] = '0;
          1: operand_b[k] = REL_W'(step_q);
          2: operand_b[k] = REL_W'(step_q) << 1;
          default: operand_b[k] = REL_W'(step3_q);
        endcase
        cand_mask[k]  = mask_q;
        cand_gap[k]   = gap_q;
        cand_width[k] = width_q;
      end else begin
        operand_a[k] = table_time[row][in_period[k]];
        operand_b[k] = REL_W'(signed'(delay)) << FRAC_W;
        cand_mask[k] = mask;
        cand_gap[k] = gap;
        cand_width[k] = width;
      end
    end
  end

  // Whole fine units of each candidate from the parts and the fraction carry
  always_comb begin
    for (int k = 0; k < CANDIDATES; k++) begin
      logic [FRAC_W:0] fraction;
      fraction = {1'b0, operand_a[k][FRAC_W-1:0]} + {1'b0, operand_b[k][FRAC_W-1:0]};
      fraction_carry[k] = fraction[FRAC_W];
      fine_a[k] = operand_a[k][REL_W-1:FRAC_W];
      fine_b[k] = operand_b[k][REL_W-1:FRAC_W];
      fine_time[k] = fine_a[k] + fine_b[k] + INT_W'(fraction_carry[k]);
      next_time[k] = operand_a[k] + operand_b[k] - CYCLE_FIXED;
    end
  end

  // Classes: due when the time is in [0, 4096), that is e = c + 4
  always_comb begin
    for (int k = 0; k < CANDIDATES; k++) begin
      if (beyond[k]) begin
        cand_class[k] = CLASS_WAIT;
      end else if (stale[k] || fine_time[k][INT_W-1]) begin
        cand_class[k] = CLASS_LATE;
      end else if (fine_time[k][INT_W-2:FINE_W] == '0) begin
        cand_class[k] = CLASS_DUE;
      end else begin
        cand_class[k] = CLASS_WAIT;
      end
    end
  end

  always_comb begin
    for (int k = 0; k < HANDLE_MAX; k++) begin
      logic signed [INT_W-1:0] margin;
      margin = fine_a[k] + fine_b[k] + INT_W'(fraction_carry[k]) - INT_W'(signed'(prev_q))
          - INT_W'(cand_gap[k]);
      gap_ok_prev[k] = !margin[INT_W-1];
      for (int j = 0; j < HANDLE_MAX; j++) begin
        logic signed [INT_W-1:0] pair;
        pair = fine_a[k] + fine_b[k] + INT_W'(fraction_carry[k]) - fine_a[j] - fine_b[j]
            - INT_W'(fraction_carry[j]) - INT_W'(cand_gap[k]);
        gap_ok_pair[k][j] = j < k && !pair[INT_W-1];
      end
    end
  end

  // Handling in order, up to three gates
  always_comb begin
    logic going;
    logic have_prev;
    logic [1:0] prev_slot;
    logic from_register;

    going = handle;
    have_prev = prev_valid;
    from_register = 1'b1;
    prev_slot = '0;
    taken = '0;
    count_handled = '0;
    count_late = '0;
    for (int k = 0; k < HANDLE_MAX; k++) begin
      if (going) begin
        if (cand_class[k] == CLASS_WAIT) begin
          going = 1'b0;
        end else begin
          count_handled = 2'(k + 1);
          if (!cand_mask[k]) begin
            // Masked: stepped through
          end else if (cand_class[k] == CLASS_LATE) begin
            count_late = count_late + 2'(!skip_q);
          end else if (!have_prev || (from_register ? gap_ok_prev[k] : gap_ok_pair[k][prev_slot]))
              begin
            taken[k] = 1'b1;
            have_prev = 1'b1;
            from_register = 1'b0;
            prev_slot = 2'(k);
          end else begin
            count_late = count_late + 1'b1;
          end
        end
      end
    end
    any_taken = !from_register;
    last_taken = prev_slot;
  end

  // Taken gates onto the two slots in order
  always_comb begin
    logic [1:0] slot;
    slot = '0;
    take_valid = '0;
    take_code = '0;
    take_width = '0;
    for (int k = 0; k < HANDLE_MAX; k++) begin
      if (taken[k] && slot < 2'(GATES_PER_CYCLE)) begin
        take_valid[slot[0]] = 1'b1;
        take_code[slot[0]]  = fine_time[k][FINE_W-1:0];
        take_width[slot[0]] = cand_width[k];
        slot = slot + 1'b1;
      end
    end
  end

  assign late_count = count_late;
  assign handled = count_handled;
  assign taken_candidates = taken;

  // Next state
  always_ff @(posedge clk) begin
    logic [1:0] h;
    logic signed [3:0] period_next;
    logic signed [INT_W-1:0] prev_next;

    h = count_handled;
    period_next = period_q;
    prev_next = '0;
    if (!rst_n) begin
      remaining <= '0;
      period_q <= '0;
      prev_valid <= 1'b0;
      skip_q <= 1'b0;
    end else if (start) begin
      remaining <= start_remaining;
      period_q <= start_period;
      prev_valid <= 1'b0;
      skip_q <= 1'b1;
    end else if (handle) begin
      skip_q <= 1'b0;
      if (7'(h) < remaining) begin
        remaining <= remaining - 7'(h);
        period_next = period_q;
      end else if (first[h]) begin
        remaining <= '0;
        period_next = period_of[h];
      end else begin
        remaining <= period_gates - 7'(in_period[h]);
        period_next = period_of[h] + 4'sd1;
      end
      if (epoch_next) begin
        period_q <= period_next == PERIOD_LOW ? PERIOD_LOW : period_next - 4'sd1;
      end else begin
        period_q <= period_next;
      end

      // The previous gate kept, forgotten once it is too old to matter
      if (any_taken) begin
        prev_next = fine_time[last_taken] - CYCLE_FINE;
        prev_valid <= 1'b1;
      end else begin
        prev_next = INT_W'(signed'(prev_q)) - CYCLE_FINE;
        if (prev_next < INT_W'(signed'(PREV_OLDEST))) begin
          prev_valid <= 1'b0;
        end
      end
      prev_q <= PREV_W'(prev_next);
    end
  end

  // Times and the settings of the locked period
  always_ff @(posedge clk) begin
    if (start) begin
      time_q <= start_time;
      step_q <= start_step;
      step3_q <= start_step3;
      mask_q <= start_mask;
      gap_q <= start_gap;
      width_q <= start_width;
    end else if (handle) begin
      if (7'(count_handled) < remaining) begin
        time_q <= next_time[count_handled];
      end else if (!first[count_handled]) begin
        time_q  <= stale[count_handled] ? STALE_TIME : next_time[count_handled];
        step_q  <= step;
        step3_q <= step3;
        mask_q  <= mask;
        gap_q   <= gap;
        width_q <= width;
      end
    end
  end

endmodule
