// Assertions on the gate generator: port slots, gate identities, the quiet
// ports while stopped, the reach of the epoch in use, skips and the counts
module abq_gate_gen_chk #(
    parameter int unsigned COUNT_W = abq_pkg::GATE_COUNT_W
) (
    input logic clk,
    input logic rst_n,
    input logic enable_q,
    input logic stop,
    input logic take,
    input abq_pkg::coarse_t count,
    input logic publish,
    input logic restart,
    input abq_pkg::coarse_t publish_coarse,
    input logic [abq_pkg::NUM_DATA_INPUTS-1:0] start_valid,
    input logic [abq_pkg::NUM_DATA_INPUTS-1:0][1:0] handled,
    input logic [abq_pkg::NUM_DATA_INPUTS-1:0][2:0] taken_candidates,
    input logic [abq_pkg::NUM_DATA_INPUTS-1:0][abq_pkg::GATES_PER_CYCLE-1:0] taken_valid,
    input logic [abq_pkg::NUM_DATA_INPUTS-1:0] switched,
    input logic [abq_pkg::NUM_DATA_INPUTS-1:0] skipping,
    input logic [abq_pkg::NUM_DATA_INPUTS-1:0][1:0] skip_count,
    input logic [abq_pkg::NUM_DATA_INPUTS-1:0][1:0] late_count,
    input logic [abq_pkg::NUM_DATA_INPUTS-1:0][abq_pkg::GATE_KINDS-1:0][abq_pkg::GATE_COUNT_W-1:0] live_counts,
    input logic [abq_pkg::NUM_DATA_INPUTS-1:0][abq_pkg::GATES_PER_CYCLE-1:0] gate_valid,
    input logic [abq_pkg::NUM_DATA_INPUTS-1:0][abq_pkg::GATES_PER_CYCLE-1:0][abq_pkg::FINE_W-1:0] gate_code,
    input logic [abq_pkg::NUM_DATA_INPUTS-1:0][abq_pkg::GATE_WIDTH_W-1:0] gate_width
);
  import abq_pkg::*;

  localparam int unsigned ID_W = 40;

  logic previous_rst_n;
  logic previous_enable_q;

  // The first edge has no previous cycle, so its ports are still the power-up state
  bit first_edge_done = 1'b0;
  logic [1:0] take_pipe;

  // A count restarts at the edge that ends the cycle of the stats unit's
  // take, which comes one cycle after the take cycle
  always_ff @(posedge clk) begin
    previous_rst_n <= rst_n;
    previous_enable_q <= enable_q;
    first_edge_done <= 1'b1;
    take_pipe <= {take_pipe[0], take};
  end

  // Epoch in use, followed from the publishes, and its reach
  localparam int unsigned REACH_CYCLES = 1024;

  logic [GATE_EPOCH_DELAY-1:0] publish_pipe;
  coarse_t [GATE_EPOCH_DELAY-1:0] coarse_pipe;
  coarse_t in_use;
  coarse_t in_use_distance;
  logic in_reach;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      publish_pipe <= '0;
    end else begin
      publish_pipe <= {publish_pipe[GATE_EPOCH_DELAY-2:0], publish && !restart};
    end
    coarse_pipe <= {coarse_pipe[GATE_EPOCH_DELAY-2:0], publish_coarse};
    if (publish_pipe[GATE_EPOCH_DELAY-2]) begin
      in_use <= coarse_pipe[GATE_EPOCH_DELAY-2];
    end
  end

  assign in_use_distance = in_use - count + coarse_t'(REACH_CYCLES);
  assign in_reach = in_use_distance < coarse_t'(2 * REACH_CYCLES);

  for (genvar i = 0; i < NUM_DATA_INPUTS; i++) begin : g_input
    // Identities: the place of a gate in its input's sequence since the start
    logic [ID_W-1:0] position;
    logic [GATES_PER_CYCLE-1:0][ID_W-1:0] taken_id;
    logic [GATE_LOOK-1:0][GATES_PER_CYCLE-1:0][ID_W-1:0] id_pipe;
    logic [ID_W-1:0] last_id;
    logic emitted_any;
    logic [GATE_KINDS-1:0][GATE_COUNT_W-1:0] previous_live;

    always_comb begin
      logic [1:0] slot;
      slot = '0;
      taken_id = '0;
      for (int k = 0; k < 3; k++) begin
        if (taken_candidates[i][k] && slot < 2'(GATES_PER_CYCLE)) begin
          taken_id[slot[0]] = position + ID_W'(k);
          slot = slot + 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n || start_valid[i]) begin
        position <= '0;
        emitted_any <= 1'b0;
        last_id <= '0;
      end else begin
        position <= position + ID_W'(handled[i]);
        if (gate_valid[i][1]) begin
          last_id <= id_pipe[GATE_LOOK-1][1];
          emitted_any <= 1'b1;
        end else if (gate_valid[i][0]) begin
          last_id <= id_pipe[GATE_LOOK-1][0];
          emitted_any <= 1'b1;
        end
      end
      id_pipe <= {id_pipe[GATE_LOOK-2:0], taken_id};
      previous_live <= live_counts[i];
    end

    second_with_first :
    assert property (@(posedge clk) disable iff (!rst_n) gate_valid[i][1] |-> gate_valid[i][0])
    else $error("gate: input %0d has a second gate without a first", i);

    codes_in_order :
    assert property (@(posedge clk) disable iff (!rst_n) gate_valid[i][1]
        |-> gate_code[i][0] < gate_code[i][1])
    else $error("gate: input %0d emits its two gates out of order", i);

    two_taken_at_most :
    assert property (@(posedge clk) disable iff (!rst_n) $countones(taken_candidates[i]) <= 2)
    else $error("gate: input %0d takes three gates for one cycle", i);

    taken_within_handled :
    assert property (@(posedge clk) disable iff (!rst_n)
        (taken_candidates[i] >> handled[i]) == '0)
    else $error("gate: input %0d takes a gate it did not handle", i);

    identity_once :
    assert property (@(posedge clk) disable iff (!rst_n) gate_valid[i][0] && emitted_any
        |-> id_pipe[GATE_LOOK-1][0] > last_id)
    else $error("gate: input %0d emits a gate identity again", i);

    identity_order :
    assert property (@(posedge clk) disable iff (!rst_n) gate_valid[i][1]
        |-> id_pipe[GATE_LOOK-1][1] > id_pipe[GATE_LOOK-1][0])
    else $error("gate: input %0d emits one gate identity twice in a cycle", i);

    quiet_after_reset :
    assert property (@(posedge clk) first_edge_done && !previous_rst_n |-> gate_valid[i] == '0
        && gate_code[i] == '0 && gate_width[i] == '0)
    else $error("gate: input %0d drives its port right after reset", i);

    quiet_while_disabled :
    assert property (@(posedge clk) disable iff (!rst_n) previous_rst_n && !previous_enable_q
        |-> gate_valid[i] == '0 && gate_code[i] == '0 && gate_width[i] == '0)
    else $error("gate: input %0d drives its port while disabled", i);

    taken_within_reach :
    assert property (@(posedge clk) disable iff (!rst_n) taken_valid[i] != '0 |-> in_reach)
    else $error("gate: input %0d takes a gate from an epoch out of reach", i);

    skip_after_switch :
    assert property (@(posedge clk) disable iff (!rst_n) skip_count[i] != '0
        |-> skipping[i] || switched[i])
    else $error("gate: input %0d skips a gate outside a switch", i);

    handled_counted_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        3'(skip_count[i]) + 3'(late_count[i]) + 3'($countones(taken_candidates[i]))
        <= 3'(handled[i]))
    else $error("gate: input %0d counts more gates than it handled", i);

    no_take_while_stopped :
    assert property (@(posedge clk) disable iff (!rst_n) stop |-> taken_valid[i] == '0)
    else $error("gate: input %0d takes a gate in a stop cycle", i);

    for (genvar kind = 0; kind < GATE_KINDS; kind++) begin : g_kind
      count_rises :
      assert property (@(posedge clk) disable iff (!rst_n) previous_rst_n && !take_pipe[0]
          |-> live_counts[i][kind] >= previous_live[kind])
      else $error("gate: count %0d of input %0d fell outside a take", kind, i);

      count_bounded :
      assert property (@(posedge clk) disable iff (!rst_n)
          live_counts[i][kind] <= GATE_COUNT_W'((64'd1 << COUNT_W) - 1))
      else $error("gate: count %0d of input %0d passed its width", kind, i);
    end
  end

endmodule

bind abq_gate_gen abq_gate_gen_chk #(
    .COUNT_W(COUNT_W)
) u_abq_gate_gen_chk (
    .clk(clk),
    .rst_n(rst_n),
    .enable_q(enable_q),
    .stop(stop),
    .take(snapshot.take),
    .count(count),
    .publish(epoch.publish),
    .restart(epoch.restart),
    .publish_coarse(epoch.bundle.epoch[abq_pkg::TIME_W-1:abq_pkg::FINE_W]),
    .start_valid(start_valid),
    .handled(handled),
    .taken_candidates(taken_candidates),
    .taken_valid(taken_valid),
    .switched(switched),
    .skipping(skipping),
    .skip_count(skip_count),
    .late_count(late_count),
    .live_counts(live_counts),
    .gate_valid(gate_valid),
    .gate_code(gate_code),
    .gate_width(gate_width)
);
