// Gate walker of one data input. It holds the next gate of the locked pilot
// period as a time relative to (count + 12) x 4096 in 24.22 fixed point, and
// reads the first gates of later periods from the shared table, which the
// precompute refreshes every cycle for the epoch and settings in use. Each
// cycle it looks at four candidates and handles up to three in order: a
// candidate waits, is dropped as LATE or is taken for the cycle four ahead.
// Every period runs under the input's committed set. The walker forms its
// candidates under the committed set and under the seen set, and at a period
// boundary moves to the seen set only if its first gate there is still
// takeable, also while it waits on that gate.
module abq_gate_walker #(
    parameter int unsigned REL_W = 46,
    parameter int unsigned STEP_W = 40
) (
    input logic clk,
    input logic rst_n,

    // Handling and start
    input logic handle,
    input logic start,
    input logic start_offered,
    input logic [6:0] start_remaining,
    input logic [REL_W-1:0] start_time,
    input logic signed [3:0] start_period,
    input logic [STEP_W-1:0] start_step,
    input logic [STEP_W+1:0] start_step3,
    input logic start_mask,
    input logic [abq_pkg::GATE_GAP_W:0] start_gap,
    input logic [abq_pkg::GATE_WIDTH_W-1:0] start_width,
    input logic [3:0] start_pitch,
    input logic [abq_pkg::GATE_OFFSET_W-1:0] start_offset,
    input logic signed [abq_pkg::GATE_DELAY_W-1:0] start_delay,

    // Epoch and settings in use and seen in this cycle
    input logic epoch_next,
    input logic [3:0][3:0][REL_W-1:0] table_time,
    input logic [3:0][REL_W-1:0] row_base,
    input logic [STEP_W-1:0] step,
    input logic [STEP_W+1:0] step3,
    input logic [3:0] pitch,
    input logic [abq_pkg::GATE_OFFSET_W-1:0] offset,
    input logic mask,
    input logic [abq_pkg::GATE_GAP_W:0] gap,
    input logic [abq_pkg::GATE_WIDTH_W-1:0] width,
    input logic signed [abq_pkg::GATE_DELAY_W-1:0] delay,

    // Seen-set gates for the next cycle from slot 0 of a period, without
    // the delay, and the committed-set steps for the next cycle's epoch
    input logic [3:0][REL_W-1:0] seen_part,
    input logic [STEP_W-1:0] seen_step,
    input logic [STEP_W+1:0] seen_step3,
    input logic [abq_pkg::PERIOD_W-1:0] next_period,
    input logic [abq_pkg::PERIOD_W+1:0] next_period3,

    // Gates taken for the cycle four ahead, the earlier in slot 0
    output logic [abq_pkg::GATES_PER_CYCLE-1:0] take_valid,
    output logic [abq_pkg::GATES_PER_CYCLE-1:0][abq_pkg::FINE_W-1:0] take_code,
    output logic [abq_pkg::GATES_PER_CYCLE-1:0][abq_pkg::GATE_WIDTH_W-1:0] take_width,
    output logic [1:0] late_count,

    // Handled candidates and which of them were taken
    output logic [1:0] handled,
    output logic [2:0] taken_candidates,
    output logic changed,
    output logic kept
);
  import abq_pkg::*;

  localparam int unsigned FRAC_W = EPOCH_FRAC_W;
  localparam int unsigned INT_W = REL_W - FRAC_W;
  localparam int unsigned CANDIDATES = 4;
  localparam int unsigned HANDLE_MAX = 3;
  localparam int unsigned CYCLE_LSB = FINE_W + FRAC_W;
  localparam int unsigned PREV_W = 19;
  localparam int unsigned SETS = 3;
  localparam int unsigned KEPT = 0;
  localparam int unsigned SEEN = 1;
  localparam int unsigned SEEN_LATER = 2;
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
  logic skip_q;

  // Committed set; mask, gap and width also serve the locked period
  logic mask_q;
  logic [GATE_GAP_W:0] gap_q;
  logic [GATE_WIDTH_W-1:0] width_q;
  logic [3:0] pitch_q;
  logic [GATE_OFFSET_W-1:0] offset_q;
  logic signed [GATE_DELAY_W-1:0] delay_q;

  // Committed-set gates from slot 0 of a period, for the epoch in use
  logic [CANDIDATES-1:0][REL_W-1:0] kept_part;
  logic [STEP_W-1:0] kept_step;
  logic [STEP_W+1:0] kept_step3;
  logic [CANDIDATES-1:0][REL_W-1:0] own_part;
  logic [STEP_W-1:0] own_step;
  logic [STEP_W+1:0] own_step3;
  logic [CANDIDATES-1:0][REL_W-1:0] taken_part;
  logic [STEP_W-1:0] taken_step;
  logic [STEP_W+1:0] taken_step3;
  logic part_taken;

  // Candidates under three readings: the committed set, the seen set from
  // the first boundary, and the seen set from the committed set's second
  // boundary. Each reading keeps the candidates before its own start. A
  // fourth entry repeats the committed reading, so that a two-bit index
  // never reads past the end.
  logic [CANDIDATES-1:0] locked;
  logic [1:0] second_boundary;
  logic [SETS-1:0][CANDIDATES-1:0][REL_W-1:0] operand_a;
  logic [SETS-1:0][CANDIDATES-1:0][REL_W-1:0] operand_b;
  logic [SETS:0][CANDIDATES-1:0][REL_W-1:0] next_time;
  logic [SETS:0][CANDIDATES-1:0][INT_W-1:0] fine_time;
  logic [SETS:0][CANDIDATES-1:0] first;
  logic [SETS:0][CANDIDATES-1:0] stale;
  logic [SETS:0][CANDIDATES-1:0] beyond;
  logic [SETS:0][CANDIDATES-1:0][6:0] in_period;
  logic signed [SETS:0][CANDIDATES-1:0][3:0] period_of;
  logic [SETS-1:0][CANDIDATES-1:0][GATE_GAP_W:0] cand_gap;
  logic [SETS:0][6:0] period_gates;
  class_e [SETS:0][CANDIDATES-1:0] cand_class;

  assign period_gates[KEPT] = 7'(9'd256 >> pitch_q);
  assign period_gates[SEEN] = 7'(9'd256 >> pitch);
  assign period_gates[SEEN_LATER] = 7'(9'd256 >> pitch);
  assign period_gates[SETS] = period_gates[KEPT];
  // The committed set's second boundary lies among the candidates only at
  // N = 128 and 256
  logic [2:0] boundary_step;

  assign boundary_step = pitch_q == 4'd8 ? 3'd1 : pitch_q == 4'd7 ? 3'd2 : 3'd4;
  assign second_boundary = 2'(remaining[1:0] + boundary_step[1:0]);

  // Candidate k is gate k of the locked period while k < remaining, and
  // otherwise a gate of the progression that the reading starts
  always_comb begin
    for (int set = 0; set < SETS; set++) begin
      for (int k = 0; k < CANDIDATES; k++) begin
        logic [1:0] from_start;
        logic [1:0] across;
        logic signed [3:0] period;
        logic [3:0] set_pitch;
        logic [1:0] row;
        logic own;

        locked[k] = 7'(k) < remaining;
        own = set != SEEN_LATER
            || (remaining[6:2] == '0 && 3'(remaining[1:0]) + boundary_step <= 3'(k));
        set_pitch = set == KEPT || !own ? pitch_q : pitch;
        from_start = set == SEEN_LATER && own ? 2'(k - int'(second_boundary))
            : 2'(k - int'(remaining));
        across = 2'(from_start >> (4'(GATE_PITCH_MAX) - set_pitch));
        in_period[set][k] = 7'(from_start & 2'((9'd256 >> set_pitch) - 1'b1));
        period = period_q + 4'(across) + (set == SEEN_LATER && own ? 4'sd1 : 4'sd0);
        row = 2'(period + 4'sd1);
        period_of[set][k] = period;
        stale[set][k] = !locked[k] && period < -4'sd1;
        beyond[set][k] = !locked[k] && period > 4'sd2;
        first[set][k] = !locked[k] && in_period[set][k] == '0;

        if (locked[k]) begin
          operand_a[set][k] = time_q;
          case (k)
            0: operand_b[set][k] = '0;
            1: operand_b[set][k] = REL_W'(step_q);
            2: operand_b[set][k] = REL_W'(step_q) << 1;
            default: operand_b[set][k] = REL_W'(step3_q);
          endcase
          cand_gap[set][k] = gap_q;
        end else if (set == KEPT || !own) begin
          operand_a[set][k] = row_base[row];
          operand_b[set][k] = kept_part[in_period[set][k][1:0]];
          cand_gap[set][k] = gap_q;
        end else begin
          operand_a[set][k] = table_time[row][in_period[set][k][1:0]];
          operand_b[set][k] = REL_W'(signed'(delay)) << FRAC_W;
          cand_gap[set][k] = gap;
        end
      end
    end
    in_period[SETS] = in_period[KEPT];
    period_of[SETS] = period_of[KEPT];
    stale[SETS] = stale[KEPT];
    beyond[SETS] = beyond[KEPT];
    first[SETS] = first[KEPT];
  end

  // Whole fine units of each candidate from the parts and the fraction carry
  logic [SETS-1:0][CANDIDATES-1:0] fraction_carry;

  always_comb begin
    for (int set = 0; set < SETS; set++) begin
      for (int k = 0; k < CANDIDATES; k++) begin
        logic [FRAC_W:0] fraction;
        fraction = {1'b0, operand_a[set][k][FRAC_W-1:0]} + {1'b0, operand_b[set][k][FRAC_W-1:0]};
        fraction_carry[set][k] = fraction[FRAC_W];
        fine_time[set][k] = INT_W'(operand_a[set][k][REL_W-1:FRAC_W])
            + INT_W'(operand_b[set][k][REL_W-1:FRAC_W]) + INT_W'(fraction_carry[set][k]);
        next_time[set][k] = operand_a[set][k] + operand_b[set][k] - CYCLE_FIXED;
      end
    end
    fine_time[SETS] = fine_time[KEPT];
    next_time[SETS] = next_time[KEPT];
  end

  // Classes: due when the time is in [0, 4096), that is e = c + 4
  always_comb begin
    for (int set = 0; set < SETS; set++) begin
      for (int k = 0; k < CANDIDATES; k++) begin
        if (beyond[set][k]) begin
          cand_class[set][k] = CLASS_WAIT;
        end else if (stale[set][k] || fine_time[set][k][INT_W-1]) begin
          cand_class[set][k] = CLASS_LATE;
        end else if (fine_time[set][k][INT_W-2:FINE_W] == '0) begin
          cand_class[set][k] = CLASS_DUE;
        end else begin
          cand_class[set][k] = CLASS_WAIT;
        end
      end
    end
    cand_class[SETS] = cand_class[KEPT];
  end

  // Gap checks against the previous gate kept and between candidates, each
  // one add of the operand parts
  logic [SETS:0][HANDLE_MAX-1:0] gap_ok_prev;
  logic [SETS:0][HANDLE_MAX-1:0][HANDLE_MAX-1:0] gap_ok_pair;

  always_comb begin
    for (int set = 0; set < SETS; set++) begin
      for (int k = 0; k < HANDLE_MAX; k++) begin
        logic signed [INT_W-1:0] margin;
        margin = INT_W'(operand_a[set][k][REL_W-1:FRAC_W]) + INT_W'(operand_b[set][k][REL_W-1:FRAC_W])
            + INT_W'(fraction_carry[set][k]) - INT_W'(signed'(prev_q)) - INT_W'(cand_gap[set][k]);
        gap_ok_prev[set][k] = !margin[INT_W-1];
        for (int j = 0; j < HANDLE_MAX; j++) begin
          logic signed [INT_W-1:0] pair;
          pair = INT_W'(operand_a[set][k][REL_W-1:FRAC_W])
              + INT_W'(operand_b[set][k][REL_W-1:FRAC_W]) + INT_W'(fraction_carry[set][k])
              - INT_W'(operand_a[set][j][REL_W-1:FRAC_W])
              - INT_W'(operand_b[set][j][REL_W-1:FRAC_W]) - INT_W'(fraction_carry[set][j])
              - INT_W'(cand_gap[set][k]);
          gap_ok_pair[set][k][j] = j < k && !pair[INT_W-1];
        end
      end
    end
    gap_ok_prev[SETS] = gap_ok_prev[KEPT];
    gap_ok_pair[SETS] = gap_ok_pair[KEPT];
  end

  // Handling in order, up to three gates. At the first two boundaries of
  // the committed set the seen set is tested: takeable means not late and
  // clear of the previous gate. A third boundary in one cycle only follows
  // a gate more than a pilot period late.
  logic [HANDLE_MAX-1:0] taken;
  logic [1:0] count_handled;
  logic [1:0] count_late;
  logic any_taken;
  logic [1:0] last_taken;
  logic [1:0] chosen;
  logic [HANDLE_MAX-1:0] under_seen;
  logic committed;
  logic boundary_kept;

  always_comb begin
    logic going;
    logic have_prev;
    logic [1:0] prev_slot;
    logic from_register;
    logic [1:0] tests;
    logic [1:0] tested;
    logic takeable;
    logic cand_mask;

    going = handle;
    have_prev = prev_valid;
    from_register = 1'b1;
    prev_slot = '0;
    taken = '0;
    count_handled = '0;
    count_late = '0;
    tests = '0;
    tested = 2'(SEEN);
    takeable = 1'b0;
    cand_mask = 1'b0;
    chosen = 2'(KEPT);
    committed = 1'b0;
    boundary_kept = 1'b0;
    under_seen = '0;
    for (int k = 0; k < HANDLE_MAX; k++) begin
      if (going && chosen == 2'(KEPT) && first[KEPT][k] && tests < 2'd2) begin
        tested = tests == '0 ? 2'(SEEN) : 2'(SEEN_LATER);
        takeable = !beyond[tested][k] && cand_class[tested][k] != CLASS_LATE && (!have_prev
            || (from_register ? gap_ok_prev[tested][k] : gap_ok_pair[tested][k][prev_slot]));
        if (takeable) begin
          chosen = tested;
          committed = 1'b1;
        end else begin
          boundary_kept = 1'b1;
        end
        tests = tests + 1'b1;
      end
      under_seen[k] = !locked[k] && chosen != 2'(KEPT);
      cand_mask = under_seen[k] ? mask : mask_q;
      if (going) begin
        if (cand_class[chosen][k] == CLASS_WAIT) begin
          going = 1'b0;
        end else begin
          count_handled = 2'(k + 1);
          if (!cand_mask) begin
            // Masked: stepped through
          end else if (cand_class[chosen][k] == CLASS_LATE) begin
            count_late = count_late + 2'(!skip_q);
          end else if (!have_prev || (from_register ? gap_ok_prev[chosen][k]
              : gap_ok_pair[chosen][k][prev_slot])) begin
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

  // Boundaries at which a seen set that differs was taken up or kept out
  logic differs;

  assign differs = pitch_q != pitch || offset_q != offset || delay_q != delay || gap_q != gap
      || mask_q != mask || width_q != width;
  assign changed = committed && differs;
  assign kept = boundary_kept && differs;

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
        take_code[slot[0]] = fine_time[chosen][k][FINE_W-1:0];
        take_width[slot[0]] = under_seen[k] ? width : width_q;
        slot = slot + 1'b1;
      end
    end
  end

  assign late_count = count_late;
  assign handled = count_handled;
  assign taken_candidates = taken;

  // Next period numbers and gates left for every outcome, ahead of the
  // decision; a new epoch in use moves the period numbers down by one
  function automatic logic signed [3:0] renumbered(input logic signed [3:0] period,
                                                   input logic epoch_moves);
    if (!epoch_moves) begin
      return period;
    end
    return period == PERIOD_LOW ? PERIOD_LOW : period - 4'sd1;
  endfunction

  logic signed [3:0] period_locked;
  logic signed [SETS:0][CANDIDATES-1:0][3:0] period_at_first;
  logic signed [SETS:0][CANDIDATES-1:0][3:0] period_inside;
  logic [SETS:0][CANDIDATES-1:0][6:0] remaining_inside;

  always_comb begin
    period_locked = renumbered(period_q, epoch_next);
    for (int set = 0; set <= SETS; set++) begin
      for (int k = 0; k < CANDIDATES; k++) begin
        period_at_first[set][k] = renumbered(period_of[set][k], epoch_next);
        period_inside[set][k] = renumbered(period_of[set][k] + 4'sd1, epoch_next);
        remaining_inside[set][k] = period_gates[set] - in_period[set][k];
      end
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
        period_q <= period_locked;
      end else if (first[chosen][h]) begin
        remaining <= '0;
        period_q <= period_at_first[chosen][h];
      end else begin
        remaining <= remaining_inside[chosen][h];
        period_q <= period_inside[chosen][h];
      end

      // The previous gate kept, forgotten once it is too old to matter
      if (any_taken) begin
        prev_next = fine_time[chosen][last_taken] - CYCLE_FINE;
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
        time_q <= next_time[KEPT][count_handled];
      end else if (!first[chosen][count_handled]) begin
        time_q <= stale[chosen][count_handled] ? STALE_TIME : next_time[chosen][count_handled];
        step_q <= chosen == 2'(KEPT) ? kept_step : step;
        step3_q <= chosen == 2'(KEPT) ? kept_step3 : step3;
      end
    end
  end

  // Committed set: from the start, then at every commit. The gap and pitch
  // are reset to legal values because the committed-set candidates use them.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gap_q <= (GATE_GAP_W + 1)'(GATE_GAP_FLOOR);
      pitch_q <= 4'(GATE_PITCH_MIN);
    end else if (start) begin
      gap_q <= start_gap;
      pitch_q <= start_pitch;
    end else if (handle && committed) begin
      gap_q <= gap;
      pitch_q <= pitch;
    end
    if (start) begin
      mask_q <= start_mask;
      width_q <= start_width;
      offset_q <= start_offset;
      delay_q <= start_delay;
    end else if (handle && committed) begin
      mask_q <= mask;
      width_q <= width;
      offset_q <= offset;
      delay_q <= delay;
    end
  end

  // Committed-set gates for the next cycle: OFFSET x T + x N T + delay from
  // slot 0 of the period, and the step, for the set kept, the set of a start
  // or the seen set on a commit
  localparam int unsigned OFFSET_PRODUCT_W = PERIOD_W + GATE_OFFSET_W;

  logic [GATE_OFFSET_W-1:0] kept_offset;
  logic [3:0] kept_pitch;
  logic signed [GATE_DELAY_W-1:0] kept_delay;
  logic [OFFSET_PRODUCT_W-1:0] kept_offset_time;
  logic [REL_W-1:0] kept_base;
  logic [STEP_W-1:0] kept_step_next;
  logic [STEP_W+1:0] kept_step3_next;
  logic [CANDIDATES-1:0][REL_W-1:0] kept_part_next;
  logic [CANDIDATES-1:0][REL_W-1:0] seen_part_next;

  // The start as offered, before the stop and reach checks of the unit, so
  // that the count compare stays off the product. A start that is then
  // dropped leaves the walker stopped until the next one.
  assign kept_offset = start_offered ? start_offset : offset_q;
  assign kept_pitch = start_offered ? start_pitch : pitch_q;
  assign kept_delay = start_offered ? start_delay : delay_q;
  assign kept_offset_time = OFFSET_PRODUCT_W'(next_period) * OFFSET_PRODUCT_W'(kept_offset);
  assign kept_base = REL_W'(kept_offset_time) + (REL_W'(signed'(kept_delay)) << FRAC_W);
  assign kept_step_next = STEP_W'(next_period) << kept_pitch;
  assign kept_step3_next = (STEP_W + 2)'(next_period3) << kept_pitch;
  assign kept_part_next[0] = kept_base;
  assign kept_part_next[1] = kept_base + REL_W'(kept_step_next);
  assign kept_part_next[2] = kept_base + (REL_W'(kept_step_next) << 1);
  assign kept_part_next[3] = kept_base + REL_W'(kept_step3_next);

  always_comb begin
    for (int x = 0; x < CANDIDATES; x++) begin
      seen_part_next[x] = seen_part[x] + (REL_W'(signed'(delay)) << FRAC_W);
    end
  end

  // Both are registered and the commit picks one after the register, which
  // keeps the decision off the adds
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      part_taken <= 1'b0;
    end else begin
      part_taken <= handle && committed;
    end
    own_part <= kept_part_next;
    own_step <= kept_step_next;
    own_step3 <= kept_step3_next;
    taken_part <= seen_part_next;
    taken_step <= seen_step;
    taken_step3 <= seen_step3;
  end

  assign kept_part = part_taken ? taken_part : own_part;
  assign kept_step = part_taken ? taken_step : own_step;
  assign kept_step3 = part_taken ? taken_step3 : own_step3;

endmodule
