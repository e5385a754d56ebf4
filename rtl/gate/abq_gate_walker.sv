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

    // Epoch in use and the seen set's table, and for the next cycle the
    // place of each candidate past a boundary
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

  // Place of candidate k: gate k of the locked period while k < remaining,
  // and otherwise the seen set's gate that the table places from the
  // boundary on. The places are registered a cycle ahead for every outcome
  // of the decision, so that the operand muxes start from flops.
  typedef struct packed {
    logic locked;
    logic boundary;
    logic first;
    logic stale;
    logic beyond;
    logic [1:0] row;
    logic [1:0] index;
    logic signed [3:0] period;
    logic [6:0] left;
  } place_t;

  function automatic place_t place_of(input logic [1:0] k, input logic [6:0] gates_left,
                                      input logic signed [3:0] period_next,
                                      input logic [3:0][1:0] across,
                                      input logic [3:0][1:0] index,
                                      input logic [3:0] first_gate,
                                      input logic [3:0][6:0] left);
    place_t place;
    logic [1:0] from_boundary;
    logic signed [3:0] period;
    from_boundary = k - gates_left[1:0];
    period = period_next + 4'(across[from_boundary]);
    place.locked = 7'(k) < gates_left;
    place.boundary = 7'(k) == gates_left;
    place.first = !place.locked && first_gate[from_boundary];
    place.stale = !place.locked && period < -4'sd1;
    place.beyond = !place.locked && period > 4'sd2;
    place.row = 2'(period + 4'sd1);
    place.index = index[from_boundary];
    place.period = period;
    place.left = left[from_boundary];
    return place;
  endfunction

  place_t [CANDIDATES-1:0] place_q;
  logic [CANDIDATES-1:0] locked;
  logic [CANDIDATES-1:0] first;
  logic [CANDIDATES-1:0] stale;
  logic [CANDIDATES-1:0] beyond;
  logic [CANDIDATES-1:0][6:0] left_after;
  logic signed [CANDIDATES-1:0][3:0] period_of;

  always_comb begin
    for (int k = 0; k < CANDIDATES; k++) begin
      locked[k] = place_q[k].locked;
      first[k] = place_q[k].first;
      stale[k] = place_q[k].stale;
      beyond[k] = place_q[k].beyond;
      left_after[k] = place_q[k].left;
      period_of[k] = place_q[k].period;
    end
  end

  // Times of the candidates. A locked candidate adds steps to L0 from flops;
  // a placed one adds the delay to the whole part of its table entry only,
  // since the delay has no fraction.
  logic [CANDIDATES-1:0][REL_W-1:0] next_time;
  logic [CANDIDATES-1:0][INT_W-1:0] fine_time;
  logic [CANDIDATES-1:0][INT_W-1:0] prev_candidate;
  logic [CANDIDATES-1:0][GATE_GAP_W:0] cand_gap;
  logic [CANDIDATES-1:0] cand_mask;
  logic [CANDIDATES-1:0][INT_W-1:0] whole_a;
  logic [CANDIDATES-1:0][INT_W-1:0] whole_b;
  logic [CANDIDATES-1:0] fraction_carry;
  class_e [CANDIDATES-1:0] cand_class;

  always_comb begin
    for (int k = 0; k < CANDIDATES; k++) begin
      logic [REL_W-1:0] steps;
      logic [REL_W-1:0] locked_time;
      logic [REL_W-1:0] entry;
      logic [FRAC_W:0] fraction;
      case (k)
        0: steps = '0;
        1: steps = REL_W'(step_q);
        2: steps = REL_W'(step_q) << 1;
        default: steps = REL_W'(step3_q);
      endcase
      fraction = {1'b0, time_q[FRAC_W-1:0]} + {1'b0, steps[FRAC_W-1:0]};
      locked_time = time_q + steps;
      entry = table_time[place_q[k].row][place_q[k].index];

      if (locked[k]) begin
        whole_a[k] = time_q[REL_W-1:FRAC_W];
        whole_b[k] = steps[REL_W-1:FRAC_W];
        fraction_carry[k] = fraction[FRAC_W];
        next_time[k] = locked_time - CYCLE_FIXED;
        cand_gap[k] = gap_q;
        cand_mask[k] = mask_q;
      end else begin
        whole_a[k] = entry[REL_W-1:FRAC_W];
        whole_b[k] = INT_W'(signed'(delay));
        fraction_carry[k] = 1'b0;
        next_time[k] = {entry[REL_W-1:FRAC_W] + INT_W'(signed'(delay)) - CYCLE_FINE,
                        entry[FRAC_W-1:0]};
        cand_gap[k] = gap;
        cand_mask[k] = mask;
      end
      fine_time[k] = whole_a[k] + whole_b[k] + INT_W'(fraction_carry[k]);
      prev_candidate[k] = whole_a[k] + whole_b[k] + INT_W'(fraction_carry[k]) - CYCLE_FINE;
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
  // one add of the whole parts
  logic [HANDLE_MAX-1:0] gap_ok_prev;
  logic [HANDLE_MAX-1:0][HANDLE_MAX-1:0] gap_ok_pair;

  always_comb begin
    for (int k = 0; k < HANDLE_MAX; k++) begin
      logic signed [INT_W-1:0] margin;
      margin = whole_a[k] + whole_b[k] + INT_W'(fraction_carry[k]) - INT_W'(signed'(prev_q))
          - INT_W'(cand_gap[k]);
      gap_ok_prev[k] = !margin[INT_W-1];
      for (int j = 0; j < HANDLE_MAX; j++) begin
        logic signed [INT_W-1:0] pair;
        pair = whole_a[k] + whole_b[k] + INT_W'(fraction_carry[k]) - whole_a[j] - whole_b[j]
            - INT_W'(fraction_carry[j]) - INT_W'(cand_gap[k]);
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
        if (place_q[k].boundary) begin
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

  // The walker's state after h handled gates, for h = 0 to 3, and the places
  // of the next cycle's candidates for each of them
  logic [CANDIDATES-1:0][6:0] remaining_after;
  logic signed [CANDIDATES-1:0][3:0] period_after;
  place_t [CANDIDATES-1:0][CANDIDATES-1:0] place_after;
  place_t [CANDIDATES-1:0] place_start;
  place_t [CANDIDATES-1:0] place_held;
  place_t [CANDIDATES-1:0] place_reset;

  always_comb begin
    for (int h = 0; h < CANDIDATES; h++) begin
      if (locked[h]) begin
        remaining_after[h] = remaining - 7'(h);
        period_after[h] = renumbered(period_q, epoch_next);
      end else if (first[h]) begin
        remaining_after[h] = '0;
        period_after[h] = renumbered(period_of[h], epoch_next);
      end else begin
        remaining_after[h] = left_after[h];
        period_after[h] = renumbered(period_of[h] + 4'sd1, epoch_next);
      end
    end
    for (int k = 0; k < CANDIDATES; k++) begin
      for (int h = 0; h < CANDIDATES; h++) begin
        place_after[h][k] = place_of(2'(k), remaining_after[h], period_after[h], place_across,
                                     place_index, place_first, place_left);
      end
      place_start[k] = place_of(2'(k), start_remaining, start_period, place_across, place_index,
                                place_first, place_left);
      place_held[k] = place_of(2'(k), remaining, period_q, place_across, place_index, place_first,
                               place_left);
      place_reset[k] = place_of(2'(k), '0, '0, place_across, place_index, place_first, place_left);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      place_q <= place_reset;
    end else if (start) begin
      place_q <= place_start;
    end else if (handle) begin
      place_q <= place_after[count_handled];
    end else begin
      place_q <= place_held;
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
      remaining <= remaining_after[h];
      period_q <= period_after[h];

      // The previous gate kept, forgotten once it is too old to matter
      if (any_taken) begin
        prev_next = prev_candidate[last_taken];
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
      if (locked[count_handled]) begin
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

  assign commit = handle && count_handled != '0 && !locked[2'(count_handled - 1'b1)];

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
