// Saturating GATES, HELD, LATE and SKIPPED counts of one data input and their
// copy at the stats snapshot. The events of a cycle are registered, and the
// stats unit's take comes a cycle after the take cycle, so the two line up and
// the events of the take cycle start the new interval.
module abq_gate_count #(
    parameter int unsigned COUNT_W = abq_pkg::GATE_COUNT_W
) (
    input logic clk,
    input logic rst_n,
    input logic taken,
    input logic [abq_pkg::GATE_KINDS-1:0][1:0] events,
    output logic [abq_pkg::GATE_KINDS-1:0][abq_pkg::GATE_COUNT_W-1:0] snapshot,
    output logic [abq_pkg::GATE_KINDS-1:0][abq_pkg::GATE_COUNT_W-1:0] running_count
);
  import abq_pkg::*;

  localparam logic [COUNT_W:0] COUNT_MAX = {1'b0, {COUNT_W{1'b1}}};

  logic [GATE_KINDS-1:0][1:0] events_q;
  logic [GATE_KINDS-1:0][COUNT_W-1:0] live;
  logic [GATE_KINDS-1:0][COUNT_W-1:0] copy;

  function automatic logic [COUNT_W-1:0] add_saturate(input logic [COUNT_W-1:0] value,
                                                      input logic [1:0] step);
    logic [COUNT_W:0] sum;
    sum = {1'b0, value} + (COUNT_W + 1)'(step);
    return sum > COUNT_MAX ? COUNT_MAX[COUNT_W-1:0] : sum[COUNT_W-1:0];
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events_q <= '0;
      live <= '0;
      copy <= '0;
    end else begin
      events_q <= events;
      for (int kind = 0; kind < GATE_KINDS; kind++) begin
        if (taken) begin
          copy[kind] <= live[kind];
          live[kind] <= COUNT_W'(events_q[kind]);
        end else begin
          live[kind] <= add_saturate(live[kind], events_q[kind]);
        end
      end
    end
  end

  always_comb begin
    for (int kind = 0; kind < GATE_KINDS; kind++) begin
      snapshot[kind] = GATE_COUNT_W'(copy[kind]);
      running_count[kind] = GATE_COUNT_W'(live[kind]);
    end
  end

endmodule
