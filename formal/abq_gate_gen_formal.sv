// Harness of one gate walker and its output stage. Epoch table, places,
// steps, the seen set, count and hits are free every cycle; only the gap
// floor that the unit applies and a start outside handling are assumed.
module abq_gate_gen_formal #(
    parameter int unsigned REL_W = 46,
    parameter int unsigned STEP_W = 40,
    parameter int unsigned ID_W = 12
) (
    input logic clk,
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
    input logic epoch_next,
    input logic [3:0][3:0][REL_W-1:0] table_time,
    input logic [3:0][1:0] place_across,
    input logic [3:0][1:0] place_index,
    input logic [3:0] place_first,
    input logic [3:0][6:0] place_left,
    input logic [STEP_W-1:0] step,
    input logic [STEP_W+1:0] step3,
    input logic seen_moved,
    input logic mask,
    input logic [abq_pkg::GATE_GAP_W:0] gap,
    input logic [abq_pkg::GATE_WIDTH_W-1:0] width,
    input logic signed [abq_pkg::GATE_DELAY_W-1:0] delay,
    input logic flush,
    input logic clear_width,
    input abq_pkg::coarse_t count,
    input logic hit_valid,
    input abq_pkg::coarse_t hit_coarse,
    input logic [abq_pkg::GATE_HOLDOFF_W-1:0] holdoff
);
  import abq_pkg::*;

  logic rst_n = 1'b0;
  logic [GATES_PER_CYCLE-1:0] take_valid;
  logic [GATES_PER_CYCLE-1:0][FINE_W-1:0] take_code;
  logic [GATES_PER_CYCLE-1:0][GATE_WIDTH_W-1:0] take_width;
  logic [1:0] late_count;
  logic [1:0] skip_count;
  logic [1:0] handled;
  logic [2:0] taken;
  logic switched;
  logic skipping;
  logic [GATES_PER_CYCLE-1:0] gate_valid;
  logic [GATES_PER_CYCLE-1:0][FINE_W-1:0] gate_code;
  logic [GATE_WIDTH_W-1:0] gate_width;
  logic [1:0] held_count;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  abq_gate_walker #(
      .REL_W (REL_W),
      .STEP_W(STEP_W)
  ) u_walker (
      .clk             (clk),
      .rst_n           (rst_n),
      .handle          (handle),
      .start           (start),
      .start_remaining (start_remaining),
      .start_time      (start_time),
      .start_period    (start_period),
      .start_step      (start_step),
      .start_step3     (start_step3),
      .start_mask      (start_mask),
      .start_gap       (start_gap),
      .start_width     (start_width),
      .epoch_next      (epoch_next),
      .table_time      (table_time),
      .step            (step),
      .step3           (step3),
      .place_across    (place_across),
      .place_index     (place_index),
      .place_first     (place_first),
      .place_left      (place_left),
      .seen_moved      (seen_moved),
      .mask            (mask),
      .gap             (gap),
      .width           (width),
      .delay           (delay),
      .take_valid      (take_valid),
      .take_code       (take_code),
      .take_width      (take_width),
      .late_count      (late_count),
      .skip_count      (skip_count),
      .handled         (handled),
      .taken_candidates(taken),
      .switched        (switched),
      .skipping        (skipping)
  );

  abq_gate_out u_out (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .clear_width(clear_width),
      .count      (count),
      .take_valid (take_valid),
      .take_code  (take_code),
      .take_width (take_width),
      .hit_valid  (hit_valid),
      .hit_coarse (hit_coarse),
      .holdoff    (holdoff),
      .gate_valid (gate_valid),
      .gate_code  (gate_code),
      .gate_width (gate_width),
      .held_count (held_count)
  );

  // What the unit guarantees its walkers
  always_comb begin
    assume (gap >= (GATE_GAP_W + 1)'(GATE_GAP_FLOOR));
    assume (start_gap >= (GATE_GAP_W + 1)'(GATE_GAP_FLOOR));
    assume (!(start && handle));
  end

  // Identities: a gate's place in the walker's sequence, never reset, and
  // kept from wrapping over the proof's depth
  logic [ID_W-1:0] position = '0;
  logic [GATES_PER_CYCLE-1:0][ID_W-1:0] taken_id;
  logic [GATES_PER_CYCLE-1:0] taken_mark;
  logic [GATE_LOOK-1:0][GATES_PER_CYCLE-1:0][ID_W-1:0] id_pipe;
  logic [GATE_LOOK-1:0][GATES_PER_CYCLE-1:0] mark_pipe;
  logic [ID_W-1:0] last_id = '0;
  logic emitted_any = 1'b0;

  always_comb begin
    logic [1:0] slot;
    slot = '0;
    taken_id = '0;
    taken_mark = '0;
    for (int k = 0; k < 3; k++) begin
      if (taken[k] && slot < 2'(GATES_PER_CYCLE)) begin
        taken_id[slot[0]] = position + ID_W'(k);
        taken_mark[slot[0]] = 1'b1;
        slot = slot + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    position <= position + ID_W'(handled);
    id_pipe <= {id_pipe[GATE_LOOK-2:0], taken_id};
    mark_pipe <= rst_n ? {mark_pipe[GATE_LOOK-2:0], taken_mark} : '0;
    if (!rst_n) begin
      emitted_any <= 1'b0;
    end else if (gate_valid[1]) begin
      last_id <= id_pipe[GATE_LOOK-1][1];
      emitted_any <= 1'b1;
    end else if (gate_valid[0]) begin
      last_id <= id_pipe[GATE_LOOK-1][0];
      emitted_any <= 1'b1;
    end
  end

  always_comb begin
    assume (position < ID_W'(1 << (ID_W - 1)));
  end

  // No three starts in a cycle, no identity emitted twice, and no gate
  // counted twice or skipped outside a switch
  always_comb begin
    if (rst_n) begin
      assert ($countones(taken) <= 2);
      assert (3'(skip_count) + 3'(late_count) + 3'($countones(taken)) <= 3'(handled));
      assert (skip_count == '0 || skipping || switched);
      assert (take_valid == GATES_PER_CYCLE'(taken_mark));
      assert (!gate_valid[1] || gate_valid[0]);
      assert (!gate_valid[0] || !emitted_any || id_pipe[GATE_LOOK-1][0] > last_id);
      assert (!gate_valid[1] || id_pipe[GATE_LOOK-1][1] > id_pipe[GATE_LOOK-1][0]);
    end
  end

  // Lemmas: what waits is newer than what left and older than the position
  always_comb begin
    if (rst_n) begin
      assert (!emitted_any || last_id < position);
      assert (u_walker.gap_q >= (GATE_GAP_W + 1)'(GATE_GAP_FLOOR));
      for (int stage = 0; stage < GATE_LOOK; stage++) begin
        for (int s = 0; s < GATES_PER_CYCLE; s++) begin
          if (mark_pipe[stage][s]) begin
            assert (id_pipe[stage][s] < position);
            assert (!emitted_any || id_pipe[stage][s] > last_id);
            if (s == 1) assert (mark_pipe[stage][0] && id_pipe[stage][1] > id_pipe[stage][0]);
            for (int later = 0; later < stage; later++) begin
              for (int t = 0; t < GATES_PER_CYCLE; t++) begin
                if (mark_pipe[later][t]) assert (id_pipe[later][t] > id_pipe[stage][s]);
              end
            end
          end
        end
      end
    end
  end

  // The output stage holds only what the walker took
  always_comb begin
    if (rst_n) begin
      for (int stage = 0; stage < GATE_LOOK - 1; stage++) begin
        assert ((u_out.stage[stage].valid & ~mark_pipe[stage]) == '0);
      end
      assert ((gate_valid & ~mark_pipe[GATE_LOOK-1]) == '0);
    end
  end

endmodule
