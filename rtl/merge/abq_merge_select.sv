// One-hot choice of the two lane events from registered order bits
module abq_merge_select #(
    parameter int unsigned INPUTS = abq_pkg::NUM_INPUTS
) (
    input  logic                          go,
    input  logic [INPUTS-1:0]             head_known,
    input  logic [INPUTS-1:0]             head_ready,
    input  logic [INPUTS-1:0]             second_ready,
    input  logic [INPUTS-1:0][INPUTS-1:0] head_before,
    input  logic [INPUTS-1:0][INPUTS-1:0] second_before,
    output logic [INPUTS-1:0]             lane0_pick,
    output logic [INPUTS-1:0]             lane1_pick,
    output logic                          lane1_second,
    output logic [INPUTS-1:0]             pop_one,
    output logic [INPUTS-1:0]             pop_two,
    output logic [INPUTS-1:0]             oldest
);

  logic [INPUTS-1:0] candidate;
  logic [INPUTS-1:0] second_wins;
  logic [INPUTS-1:0] runner_up;

  assign candidate = head_ready & {INPUTS{go}};

  // Oldest candidate head
  always_comb begin
    for (int input_index = 0; input_index < INPUTS; input_index++) begin
      lane0_pick[input_index]  = candidate[input_index];
      second_wins[input_index] = second_ready[input_index];
      oldest[input_index]      = head_known[input_index];
      for (int other = 0; other < INPUTS; other++) begin
        if (other != input_index) begin
          lane0_pick[input_index] &= !candidate[other] || head_before[input_index][other];
          second_wins[input_index] &= !candidate[other] || second_before[input_index][other];
          oldest[input_index] &= !head_known[other] || head_before[input_index][other];
        end
      end
    end
  end

  // Next oldest: another head, or the second entry behind lane 0
  always_comb begin
    for (int input_index = 0; input_index < INPUTS; input_index++) begin
      runner_up[input_index] = candidate[input_index] && !lane0_pick[input_index];
      for (int other = 0; other < INPUTS; other++) begin
        if (other != input_index) begin
          runner_up[input_index] &= !candidate[other] || lane0_pick[other]
              || head_before[input_index][other];
        end
      end
    end
  end

  assign lane1_second = |(lane0_pick & second_wins);
  assign lane1_pick = runner_up & {INPUTS{!lane1_second}};
  assign pop_two = lane0_pick & {INPUTS{lane1_second}};
  assign pop_one = (lane0_pick & {INPUTS{!lane1_second}}) | lane1_pick;

endmodule
