// Output stage of one data input. Gates taken in cycle c wait three cycles
// and go on the port in c + 4, unless a hit holds them off: a hit with port
// cycle h, seen here in h + 5, holds every gate of a port cycle from h + 6 on
// whose start cycle (the port cycle plus GATE_LEAD) is below h + GATE_HOLDOFF.
// Both gates of a port cycle share the start cycle, so both or neither are
// held.
module abq_gate_out (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic clear_width,
    input abq_pkg::coarse_t count,

    // Taken in this cycle for the cycle four ahead
    input logic [abq_pkg::GATES_PER_CYCLE-1:0] take_valid,
    input logic [abq_pkg::GATES_PER_CYCLE-1:0][abq_pkg::FINE_W-1:0] take_code,
    input logic [abq_pkg::GATES_PER_CYCLE-1:0][abq_pkg::GATE_WIDTH_W-1:0] take_width,

    // Hits of this input, four cycles after their port cycle
    input logic hit_valid,
    input abq_pkg::coarse_t hit_coarse,
    input logic [abq_pkg::GATE_HOLDOFF_W-1:0] holdoff,

    output logic [abq_pkg::GATES_PER_CYCLE-1:0] gate_valid,
    output logic [abq_pkg::GATES_PER_CYCLE-1:0][abq_pkg::FINE_W-1:0] gate_code,
    output logic [abq_pkg::GATE_WIDTH_W-1:0] gate_width,
    output logic [1:0] held_count
);
  import abq_pkg::*;

  localparam int unsigned WAIT_STAGES = GATE_LOOK - 1;
  localparam int unsigned START_AHEAD = GATE_LEAD + 1;

  typedef struct packed {
    logic [GATES_PER_CYCLE-1:0] valid;
    logic [GATES_PER_CYCLE-1:0][FINE_W-1:0] code;
    logic [GATES_PER_CYCLE-1:0][GATE_WIDTH_W-1:0] width;
  } slot_t;

  // Waiting gates
  slot_t [WAIT_STAGES-1:0] stage;
  slot_t taken;

  assign taken.valid = take_valid;
  assign taken.code  = take_code;
  assign taken.width = take_width;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      for (int k = 0; k < WAIT_STAGES; k++) begin
        stage[k].valid <= '0;
      end
    end else begin
      stage[0].valid <= taken.valid;
      for (int k = 1; k < WAIT_STAGES; k++) begin
        stage[k].valid <= stage[k-1].valid;
      end
    end
    stage[0].code  <= taken.code;
    stage[0].width <= taken.width;
    for (int k = 1; k < WAIT_STAGES; k++) begin
      stage[k].code  <= stage[k-1].code;
      stage[k].width <= stage[k-1].width;
    end
  end

  // The front end gives a hit four cycles after its port cycle. It is held
  // here so that, with the port register, it acts from GATE_HIT_LATENCY on.
  localparam int unsigned FRONT_END_LATENCY = 4;
  localparam int unsigned HIT_STAGES = GATE_HIT_LATENCY - FRONT_END_LATENCY - 1;

  logic [HIT_STAGES-1:0] hit_pipe;
  coarse_t [HIT_STAGES-1:0] hit_coarse_pipe;
  logic hit_q;
  coarse_t hit_coarse_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hit_pipe <= '0;
    end else begin
      hit_pipe <= HIT_STAGES'({hit_pipe, hit_valid});
    end
    hit_coarse_pipe <= (HIT_STAGES * COARSE_W)'({hit_coarse_pipe, hit_coarse});
  end

  assign hit_q = hit_pipe[HIT_STAGES-1];
  assign hit_coarse_q = hit_coarse_pipe[HIT_STAGES-1];

  // Hold-off window: the latest end of any window still open. A window closes
  // for good once it no longer holds the next port cycle, so an old end never
  // wraps back in front of the count.
  coarse_t start_next;
  coarse_t window_end;
  coarse_t hit_end;
  coarse_t hit_lead;
  coarse_t hit_beyond;
  logic window_open;
  logic old_holds;
  logic new_holds;
  logic new_inside;
  logic held;

  function automatic logic is_before(input coarse_t a, input coarse_t b);
    coarse_t difference;
    difference = a - b;
    return difference[COARSE_W-1];
  endfunction

  // The hold-off setting comes straight from its register, late in the
  // cycle, so it is added last in each compare instead of forming the new
  // end first: start_next - hit_end and hit_end - window_end, both modulo
  // the count width.
  assign start_next = count + coarse_t'(START_AHEAD);
  assign hit_end = hit_coarse_q + coarse_t'(holdoff);
  assign hit_lead = start_next - hit_coarse_q - coarse_t'(holdoff);
  assign hit_beyond = hit_coarse_q - window_end + coarse_t'(holdoff);
  assign old_holds = window_open && is_before(start_next, window_end);
  assign new_holds = hit_q && hit_lead[COARSE_W-1];
  assign new_inside = hit_beyond[COARSE_W-1];
  assign held = old_holds || new_holds;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_open <= 1'b0;
    end else begin
      window_open <= held;
    end
    if (new_holds && !(old_holds && new_inside)) begin
      window_end <= hit_end;
    end
  end

  // Port
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      gate_valid <= '0;
      gate_code  <= '0;
      held_count <= '0;
    end else begin
      for (int k = 0; k < GATES_PER_CYCLE; k++) begin
        gate_valid[k] <= !held && stage[WAIT_STAGES-1].valid[k];
        gate_code[k]  <= !held && stage[WAIT_STAGES-1].valid[k] ? stage[WAIT_STAGES-1].code[k] : '0;
      end
      held_count <= held ? 2'(stage[WAIT_STAGES-1].valid[0]) + 2'(stage[WAIT_STAGES-1].valid[1])
          : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear_width) begin
      gate_width <= '0;
    end else if (!flush && !held && stage[WAIT_STAGES-1].valid[1]) begin
      gate_width <= stage[WAIT_STAGES-1].width[1];
    end else if (!flush && !held && stage[WAIT_STAGES-1].valid[0]) begin
      gate_width <= stage[WAIT_STAGES-1].width[0];
    end
  end

endmodule
