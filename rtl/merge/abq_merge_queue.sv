// Skid FIFO of one merge input, with its first entries held in a window
//
// The oldest WINDOW entries sit in registers that shift by the number of
// entries popped (0 to 2); the rest wait in a small spill store that is
// written once and read two entries at a time to refill the window. An
// arrival that lands in the first two window places is marked fresh for one
// cycle, because its order bits are computed only in the cycle after it lands.
module abq_merge_queue #(
    parameter int unsigned DEPTH  = 16,
    parameter int unsigned WIDTH  = 84,
    parameter int unsigned WINDOW = 4
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         push,
    input  logic [ WIDTH-1:0]            push_entry,
    input  logic                         pop_one,
    input  logic                         pop_two,
    output logic                         full,
    output logic                         empty,
    output logic [WINDOW-1:0][WIDTH-1:0] window,
    output logic [WINDOW-1:0]            present,
    output logic [       1:0]            fresh
);

  localparam int unsigned SPILL = DEPTH - WINDOW;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned POINTER_W = (SPILL > 1) ? $clog2(SPILL) : 1;
  localparam int unsigned SEQUENCE = WINDOW + 2;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [POINTER_W-1:0] pointer_t;

  if (DEPTH < WINDOW + 2) begin : g_depth_check
    $error("abq_merge_queue: DEPTH must be at least WINDOW + 2");
  end

  // Pointer step with wrap, no modulo
  function automatic pointer_t advance(input pointer_t pointer, input logic [1:0] step);
    logic [POINTER_W:0] sum;
    sum = {1'b0, pointer} + (POINTER_W + 1)'(step);
    if (sum >= (POINTER_W + 1)'(SPILL)) sum = sum - (POINTER_W + 1)'(SPILL);
    return sum[POINTER_W-1:0];
  endfunction

  logic     [SPILL-1:0][WIDTH-1:0] spill;
  pointer_t                        spill_head;
  pointer_t                        spill_head_next;
  pointer_t                        spill_tail;
  count_t                          count;

  // Occupancy after this cycle's pops
  logic     [      1:0]            pop_count;
  count_t                          remaining;
  count_t                          spilled;
  count_t                          spilled_after;
  logic     [      1:0]            refill;
  logic                            accept;
  logic                            to_spill;

  assign full = count == count_t'(DEPTH);
  assign empty = count == '0;
  assign accept = push && !full;
  assign pop_count = {pop_two, pop_one};
  assign remaining = count - count_t'(pop_count);
  assign spilled = (count > count_t'(WINDOW)) ? count - count_t'(WINDOW) : '0;
  assign spilled_after = (remaining > count_t'(WINDOW)) ? remaining - count_t'(WINDOW) : '0;
  assign refill = 2'(spilled - spilled_after);
  assign to_spill = accept && remaining >= count_t'(WINDOW);

  // Spill reads at the head and one behind it
  logic [WIDTH-1:0] spill_first;
  logic [WIDTH-1:0] spill_second;

  always_comb begin
    spill_first  = '0;
    spill_second = '0;
    for (int entry = 0; entry < SPILL; entry++) begin
      if (spill_head == pointer_t'(entry)) spill_first |= spill[entry];
      if (spill_head_next == pointer_t'(entry)) spill_second |= spill[entry];
    end
  end

  // Window shift and refill
  logic [SEQUENCE-1:0][WIDTH-1:0] sequence_entry;
  logic [  WINDOW-1:0][WIDTH-1:0] window_next;

  always_comb begin
    sequence_entry = {spill_second, spill_first, window};
    for (int place = 0; place < WINDOW; place++) begin
      if (accept && remaining == count_t'(place)) begin
        window_next[place] = push_entry;
      end else if (pop_two) begin
        window_next[place] = sequence_entry[place+2];
      end else if (pop_one) begin
        window_next[place] = sequence_entry[place+1];
      end else begin
        window_next[place] = sequence_entry[place];
      end
    end
  end

  always_ff @(posedge clk) begin
    window <= window_next;
    for (int entry = 0; entry < SPILL; entry++) begin
      if (to_spill && spill_tail == pointer_t'(entry)) spill[entry] <= push_entry;
    end
  end

  // Occupancy and pointers
  count_t count_next;

  assign count_next = remaining + count_t'(accept);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count           <= '0;
      present         <= '0;
      fresh           <= '0;
      spill_head      <= '0;
      spill_head_next <= advance('0, 2'd1);
      spill_tail      <= '0;
    end else begin
      count <= count_next;
      for (int place = 0; place < WINDOW; place++) begin
        present[place] <= count_next > count_t'(place);
      end
      for (int place = 0; place < 2; place++) begin
        fresh[place] <= accept && remaining == count_t'(place);
      end
      spill_head      <= advance(spill_head, refill);
      spill_head_next <= advance(spill_head_next, refill);
      if (to_spill) spill_tail <= advance(spill_tail, 2'd1);
    end
  end

endmodule
