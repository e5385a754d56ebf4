// Order bits between the window entries of every pair of inputs
//
// Every cycle we compare the registered windows of each pair of inputs at all
// places (a, b) with a + b <= 3, and the places 0 to 3 of each input against
// the capture bound. The pops of the cycle, which arrive late, only pick which
// of these results become the head and second-entry bits of the next cycle, so
// no time comparison sits in the select-and-pop loop.
module abq_merge_order #(
    parameter int unsigned INPUTS = abq_pkg::NUM_INPUTS,
    parameter int unsigned TIME_W = 60,
    parameter int unsigned WINDOW = 4
) (
    input  logic                                      clk,
    input  logic [INPUTS-1:0][WINDOW-1:0][TIME_W-1:0] window_time,
    input  logic [TIME_W-1:0]                         bound,
    input  logic [INPUTS-1:0]                         pop_one,
    input  logic [INPUTS-1:0]                         pop_two,
    output logic [INPUTS-1:0][INPUTS-1:0]             head_before,
    output logic [INPUTS-1:0][INPUTS-1:0]             second_before,
    output logic [INPUTS-1:0]                         head_eligible,
    output logic [INPUTS-1:0]                         second_eligible
);

  // Places that a pop pattern can bring to the head or second place
  localparam int unsigned REACH = 3;

  function automatic logic earlier(input logic [TIME_W-1:0] a, input logic [TIME_W-1:0] b);
    logic [TIME_W-1:0] difference;
    difference = a - b;
    return difference[TIME_W-1];
  endfunction

  // Pair compares, ties to the lower input
  logic [INPUTS-1:0][INPUTS-1:0][WINDOW-1:0][WINDOW-1:0] goes_first;
  logic [INPUTS-1:0][WINDOW-1:0] below_bound;

  always_comb begin
    goes_first = '0;
    for (int low = 0; low < INPUTS; low++) begin
      for (int high = low + 1; high < INPUTS; high++) begin
        for (int a = 0; a < WINDOW; a++) begin
          for (int b = 0; b < WINDOW; b++) begin
            if (a + b <= REACH) begin
              goes_first[low][high][a][b] = !earlier(window_time[high][b], window_time[low][a]);
            end
          end
        end
      end
    end
    for (int input_index = 0; input_index < INPUTS; input_index++) begin
      for (int a = 0; a < WINDOW; a++) begin
        below_bound[input_index][a] = earlier(window_time[input_index][a], bound);
      end
    end
  end

  // Shift by the pops and register
  logic [INPUTS-1:0][1:0] shift;
  logic [INPUTS-1:0][INPUTS-1:0] head_first_next;
  logic [INPUTS-1:0][INPUTS-1:0] low_second_next;
  logic [INPUTS-1:0][INPUTS-1:0] high_second_next;
  logic [INPUTS-1:0] head_eligible_next;
  logic [INPUTS-1:0] second_eligible_next;

  always_comb begin
    head_first_next  = '0;
    low_second_next  = '0;
    high_second_next = '0;
    for (int input_index = 0; input_index < INPUTS; input_index++) begin
      shift[input_index] = {pop_two[input_index], pop_one[input_index]};
      head_eligible_next[input_index] = below_bound[input_index][shift[input_index]];
      second_eligible_next[input_index] = below_bound[input_index][shift[input_index]+2'd1];
    end
    for (int low = 0; low < INPUTS; low++) begin
      for (int high = low + 1; high < INPUTS; high++) begin
        head_first_next[low][high]  = goes_first[low][high][shift[low]][shift[high]];
        low_second_next[low][high]  = goes_first[low][high][shift[low]+2'd1][shift[high]];
        high_second_next[low][high] = goes_first[low][high][shift[low]][shift[high]+2'd1];
      end
    end
  end

  logic [INPUTS-1:0][INPUTS-1:0] head_first_q;
  logic [INPUTS-1:0][INPUTS-1:0] low_second_q;
  logic [INPUTS-1:0][INPUTS-1:0] high_second_q;

  always_ff @(posedge clk) begin
    head_first_q    <= head_first_next;
    low_second_q    <= low_second_next;
    high_second_q   <= high_second_next;
    head_eligible   <= head_eligible_next;
    second_eligible <= second_eligible_next;
  end

  // Full matrices for the selection
  always_comb begin
    head_before   = '0;
    second_before = '0;
    for (int low = 0; low < INPUTS; low++) begin
      for (int high = low + 1; high < INPUTS; high++) begin
        head_before[low][high]   = head_first_q[low][high];
        head_before[high][low]   = !head_first_q[low][high];
        second_before[low][high] = low_second_q[low][high];
        second_before[high][low] = !high_second_q[low][high];
      end
    end
  end

endmodule
