// Gate walker of one data input. It holds the next gate of the locked pilot
// period as a time relative to (count + 12) x 4096 in 24.22 fixed point, and
// reads the first gates of later periods from the shared table, which the
// precompute refreshes every cycle for the epoch and the seen set. Each cycle
// it looks at four candidates and handles up to three in order: a candidate
// waits, is dropped as LATE, is skipped or is taken for the cycle four ahead.
// Every period runs under the set seen when its first gate is handled. From a
// boundary after which the seen set moved until the walker has taken a gate
// and then waits, a gate that would be dropped is skipped instead.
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

    // Epoch in use and the seen set's table, with the place of each
    // candidate past the locked period
    input logic epoch_next,
    input logic [3:0][3:0][REL_W-1:0] table_time,
    input logic [STEP_W-1:0] step,
    input logic [STEP_W+1:0] step3,
    input logic [3:0][1:0] place_across,
    input logic [3:0][1:0] place_index,
    input logic [3:0] place_first,
    input logic [3:0][6:0] place_left,

    // Set seen in this cycle, and whether it differs from the last cycle's
    input logic seen_moved,
    input logic mask,
    input logic [abq_pkg::GATE_GAP_W:0] gap,
    input logic [abq_pkg::GATE_WIDTH_W-1:0] width,
    input logic signed [abq_pkg::GATE_DELAY_W-1:0] delay,

    // Gates taken for the cycle four ahead, the earlier in slot 0
    output logic [abq_pkg::GATES_PER_CYCLE-1:0] take_valid,
    output logic [abq_pkg::GATES_PER_CYCLE-1:0][abq_pkg::FINE_W-1:0] take_code,
    output logic [abq_pkg::GATES_PER_CYCLE-1:0][abq_pkg::GATE_WIDTH_W-1:0] take_width,
    output logic [1:0] late_count,
    output logic [1:0] skip_count,

    // Handled candidates, which of them were taken, and the switches
    output logic [1:0] handled,
    output logic [2:0] taken_candidates,
    output logic switched,
    output logic skipping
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

  // Locked period
  logic [6:0] remaining;
  logic [REL_W-1:0] time_q;
  logic [STEP_W-1:0] step_q;
  logic [STEP_W+1:0] step3_q;
  logic signed [3:0] period_q;
  logic signed [PREV_W-1:0] prev_q;
  logic prev_valid;
  logic start_quiet;
  logic moved_q;
  logic skip_q;
  logic skip_took_q;

  // Settings of the locked period
  logic mask_q;
  logic [GATE_GAP_W:0] gap_q;
  logic [GATE_WIDTH_W-1:0] width_q;

  // Candidate k is gate k of the locked period while k < remaining, and
  // otherwise the seen set's gate placed by the table from the boundary on
  logic [CANDIDATES-1:0] locked;
  logic [CANDIDATES-1:0][REL_W-1:0] operand_a;
  logic [CANDIDATES-1:0][REL_W-1:0] operand_b;
  logic [CANDIDATES-1:0][REL_W-1:0] next_time;
  logic [CANDIDATES-1:0][INT_W-1:0] fine_time;
  logic [CANDIDATES-1:0] first;
  logic [CANDIDATES-1:0] stale;
  logic [CANDIDATES-1:0] beyond;
  logic [CANDIDATES-1:0][6:0] left_after;
  logic signed [CANDIDATES-1:0][3:0] period_of;
  logic [CANDIDATES-1:0][GATE_GAP_W:0] cand_gap;
  logic [CANDIDATES-1:0] cand_mask;
  class_e [CANDIDATES-1:0] cand_class;

  always_comb begin
    for (int k = 0; k < CANDIDATES; k++) begin
      logic [1:0] from_boundary;
      logic [1:0] row;
      logic signed [3:0] period;

      locked[k] = 7'(k) < remaining;
      from_boundary = 2'(k) - remaining[1:0];
      period = period_q + 4'(place_across[from_boundary]);
      row = 2'(period + 4'sd1);
      period_of[k] = period;
      stale[k] = !locked[k] && period < -4'sd1;
      beyond[k] = !locked[k] && period > 4'sd2;
      first[k] = !locked[k] && place_first[from_boundary];
      left_after[k] = place_left[from_boundary];

      if (locked[k]) begin
        operand_a[k] = time_q;
        case (k)
          0: operand_b[k] = '0;
          1: operand_b[k] = REL_W'(step_q);
          2: operand_b[k] = REL_W'(step_q) << 1;
          default: operand_b[k] = REL_W'(step3_q);
        endcase
        cand_gap[k]  = gap_q;
        cand_mask[k] = mask_q;
      end else begin
        operand_a[k] = table_time[row][place_index[from_boundary]];
        operand_b[k] = REL_W'(signed'(delay)) << FRAC_W;
        cand_gap[k]  = gap;
        cand_mask[k] = mask;
      end
    end
  end

  // Whole fine units of each candidate from the parts and the fraction carry
  logic [CANDIDATES-1:0] fraction_carry;

  always_comb begin
    for (int k = 0; k < CANDIDATES; k++) begin
      logic [FRAC_W:0] fraction;
      fraction = {1'b0, operand_a[k][FRAC_W-1:0]} + {1'b0, operand_b[k][FRAC_W-1:0]};
      fraction_carry[k] = fraction[FRAC_W];
      fine_time[k] = INT_W'(operand_a[k][REL_W-1:FRAC_W]) + INT_W'(operand_b[k][REL_W-1:FRAC_W])
          + INT_W'(fraction_carry[k]);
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

  // Gap checks against the previous gate kept and between candidates, each
  // one add of the operand parts
  logic [HANDLE_MAX-1:0] gap_ok_prev;
  logic [HANDLE_MAX-1:0][HANDLE_MAX-1:0] gap_ok_pair;

  always_comb begin
    for (int k = 0; k < HANDLE_MAX; k++) begin
      logic signed [INT_W-1:0] margin;
      margin = INT_W'(operand_a[k][REL_W-1:FRAC_W]) + INT_W'(operand_b[k][REL_W-1:FRAC_W])
          + INT_W'(fraction_carry[k]) - INT_W'(signed'(prev_q)) - INT_W'(cand_gap[k]);
      gap_ok_prev[k] = !margin[INT_W-1];
      for (int j = 0; j < HANDLE_MAX; j++) begin
        logic signed [INT_W-1:0] pair;
        pair = INT_W'(operand_a[k][REL_W-1:FRAC_W]) + INT_W'(operand_b[k][REL_W-1:FRAC_W])
            + INT_W'(fraction_carry[k]) - INT_W'(operand_a[j][REL_W-1:FRAC_W])
            - INT_W'(operand_b[j][REL_W-1:FRAC_W]) - INT_W'(fraction_carry[j])
            - INT_W'(cand_gap[k]);
        gap_ok_pair[k][j] = j < k && !pair[INT_W-1];
      end
    end
  end

  // A boundary is a switch when the seen set moved after the last boundary
  // handled, even if it moved back, because the walker may have waited on a
  // gate of the other set meanwhile. The start's own cycle does not count.
  logic moved;

  assign moved = moved_q || (seen_moved && !start_quiet);

  // Handling in order, up to three gates. The take decision never depends on
  // the skip phase, which only sorts the gates not taken into LATE and SKIPPED.
  logic [HANDLE_MAX-1:0] taken;
  logic [1:0] count_handled;
  logic [1:0] count_late;
  logic [1:0] count_skip;
  logic any_taken;
  logic [1:0] last_taken;
  logic boundary_handled;
  logic phase_next;
  logic phase_took_next;

  always_comb begin
    logic going;
    logic have_prev;
    logic [1:0] prev_slot;
    logic from_register;
    logic phase;
    logic phase_took;
    logic refused;

    going = handle;
    have_prev = prev_valid;
    from_register = 1'b1;
    prev_slot = '0;
    phase = skip_q;
    phase_took = skip_took_q;
    taken = '0;
    count_handled = '0;
    count_late = '0;
    count_skip = '0;
    boundary_handled = 1'b0;
    for (int k = 0; k < HANDLE_MAX; k++) begin
      refused = 1'b0;

      // Waiting after a gate taken ends the skip phase: the walker has
      // caught up, so a later drop is a timing fault again
      if (going && cand_class[k] == CLASS_WAIT) begin
        going = 1'b0;
        phase = phase && !phase_took;
      end
      if (going) begin
        count_handled = 2'(k + 1);
        if (!locked[k] && 7'(k) == remaining) begin
          boundary_handled = 1'b1;
          if (moved) begin
            phase = 1'b1;
            phase_took = 1'b0;
          end
        end
        if (!cand_mask[k]) begin
          // Masked: stepped through
        end else if (cand_class[k] == CLASS_LATE) begin
          refused = !start_quiet || phase;
        end else if (!have_prev || (from_register ? gap_ok_prev[k] : gap_ok_pair[k][prev_slot]))
            begin
          taken[k] = 1'b1;
          have_prev = 1'b1;
          from_register = 1'b0;
          prev_slot = 2'(k);
          phase_took = 1'b1;
        end else begin
          refused = 1'b1;
        end
        if (refused && phase) begin
          count_skip = count_skip + 1'b1;
        end else if (refused) begin
          count_late = count_late + 1'b1;
        end
      end
    end
    any_taken = !from_register;
    last_taken = prev_slot;
    phase_next = phase;
    phase_took_next = phase_took;
  end

  assign switched = boundary_handled && moved;
  assign skipping = skip_q;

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
        take_code[slot[0]] = fine_time[k][FINE_W-1:0];
        take_width[slot[0]] = locked[k] ? width_q : width;
        slot = slot + 1'b1;
      end
    end
  end

  assign late_count = count_late;
  assign skip_count = count_skip;
  assign handled = count_handled;
  assign taken_candidates = taken;

  // Next period numbers for every outcome, ahead of the decision; a new epoch
  // in use moves the period numbers down by one
  function automatic logic signed [3:0] renumbered(input logic signed [3:0] period,
                                                   input logic epoch_moves);
    if (!epoch_moves) begin
      return period;
    end
    return period == PERIOD_LOW ? PERIOD_LOW : period - 4'sd1;
  endfunction

  logic signed [3:0] period_locked;
  logic signed [CANDIDATES-1:0][3:0] period_at_first;
  logic signed [CANDIDATES-1:0][3:0] period_inside;

  always_comb begin
    period_locked = renumbered(period_q, epoch_next);
    for (int k = 0; k < CANDIDATES; k++) begin
      period_at_first[k] = renumbered(period_of[k], epoch_next);
      period_inside[k] = renumbered(period_of[k] + 4'sd1, epoch_next);
    end
  end

  // Next state
  always_ff @(posedge clk) begin
    logic [1:0] h;
    logic signed [INT_W-1:0] prev_next;

    h = count_handled;
    prev_next = '0;
    if (!rst_n) begin
      remaining <= '0;
      period_q <= '0;
      prev_valid <= 1'b0;
      start_quiet <= 1'b0;
      moved_q <= 1'b0;
      skip_q <= 1'b0;
      skip_took_q <= 1'b0;
    end else if (start) begin
      remaining <= start_remaining;
      period_q <= start_period;
      prev_valid <= 1'b0;
      start_quiet <= 1'b1;
      moved_q <= 1'b0;
      skip_q <= 1'b0;
      skip_took_q <= 1'b0;
    end else if (handle) begin
      start_quiet <= 1'b0;
      moved_q <= moved && !boundary_handled;
      skip_q <= phase_next;
      skip_took_q <= phase_took_next;
      if (7'(h) < remaining) begin
        remaining <= remaining - 7'(h);
        period_q <= period_locked;
      end else if (first[h]) begin
        remaining <= '0;
        period_q <= period_at_first[h];
      end else begin
        remaining <= left_after[h];
        period_q <= period_inside[h];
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

  // Times of the locked period
  always_ff @(posedge clk) begin
    if (start) begin
      time_q <= start_time;
      step_q <= start_step;
      step3_q <= start_step3;
    end else if (handle) begin
      if (7'(count_handled) < remaining) begin
        time_q <= next_time[count_handled];
      end else if (!first[count_handled]) begin
        time_q <= stale[count_handled] ? STALE_TIME : next_time[count_handled];
        step_q <= step;
        step3_q <= step3;
      end
    end
  end

  // Settings of the locked period: from the start, then at every boundary
  // handled. The gap is reset to a legal value because the locked candidates
  // use it.
  logic commit;

  assign commit = handle && 7'(count_handled) > remaining;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gap_q <= (GATE_GAP_W + 1)'(GATE_GAP_FLOOR);
    end else if (start) begin
      gap_q <= start_gap;
    end else if (commit) begin
      gap_q <= gap;
    end
    if (start) begin
      mask_q  <= start_mask;
      width_q <= start_width;
    end else if (commit) begin
      mask_q  <= mask;
      width_q <= width;
    end
  end

endmodule
