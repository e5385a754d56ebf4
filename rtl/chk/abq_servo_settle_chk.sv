// Checker of the pull-in's settle detector: a window closes after exactly
// 256 samples, its verdict is the mean against the limit, and settled rises
// only on a good third window in a row and falls at a clear or a bad window
module abq_servo_settle_chk #(
    parameter int unsigned SAMPLE_W = 26,
    parameter int unsigned SUM_W = 34
) (
    input logic clk,
    input logic rst_n,

    input logic                       clear,
    input logic                       take,
    input logic signed [SAMPLE_W-1:0] taken,
    input logic                       window_done,
    input logic signed [   SUM_W-1:0] window_sum,
    input logic                       judged,
    input logic                       good_window,
    input logic        [         7:0] limit,
    input logic                       settled
);

  localparam int unsigned WINDOW_LOG2 = 8;
  localparam int unsigned WINDOW = 1 << WINDOW_LOG2;
  localparam int unsigned COUNT_W = 9;
  localparam int unsigned KEEP_FRAC_W = 4;

  // Reference window: its own count and sum of the samples since the last
  // window or clear
  logic [COUNT_W-1:0] ref_count;
  logic signed [SUM_W-1:0] ref_sum;
  logic signed [SUM_W-1:0] ref_next;
  logic closing;
  logic closed;
  logic signed [SUM_W-1:0] closed_sum;
  logic [7:0] limit_before;
  logic [7:0] limit_used;
  logic [SUM_W+1:0] limit_wide;
  logic signed [SUM_W+1:0] bound_high;
  logic signed [SUM_W+1:0] bound_low;
  logic signed [SUM_W+1:0] sum_wide;
  logic [1:0] good_run;
  logic settled_before;
  logic good_before;

  assign ref_next = ref_sum + SUM_W'(taken);
  assign closing  = take && !clear && ref_count == COUNT_W'(WINDOW - 1);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      ref_count <= '0;
      ref_sum   <= '0;
    end else if (take) begin
      ref_count <= closing ? '0 : ref_count + 1'b1;
      ref_sum   <= closing ? '0 : ref_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      closed <= 1'b0;
    end else begin
      closed <= closing;
    end
    closed_sum <= ref_next;
  end

  // A verdict uses the limit of two cycles before. The mean is the sum
  // shifted down, so it lies within +/-L exactly when
  // -256 L <= sum < 256 (L + 1), with L in the sum's fraction.
  always_ff @(posedge clk) begin
    limit_before <= limit;
    limit_used   <= limit_before;
  end

  assign limit_wide = {{(SUM_W - 10) {1'b0}}, limit_used, KEEP_FRAC_W'(0)};
  assign bound_high = $signed(limit_wide + 1'b1) <<< WINDOW_LOG2;
  assign bound_low  = -($signed(limit_wide) <<< WINDOW_LOG2);
  assign sum_wide   = (SUM_W + 2)'(window_sum);

  always_ff @(posedge clk) begin
    settled_before <= settled;
    good_before <= judged && good_window;
    if (!rst_n || clear) begin
      good_run <= '0;
    end else if (judged) begin
      good_run <= !good_window ? '0 : good_run == 2'd3 ? good_run : good_run + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) window_done == closed)
  else $error("servo settle: window closed after %0d samples", ref_count);

  assert property (@(posedge clk) disable iff (!rst_n) closed |-> window_sum == closed_sum)
  else $error("servo settle: window sum %0d, expected %0d", window_sum, closed_sum);

  assert property (@(posedge clk) disable iff (!rst_n)
      judged |-> good_window == (sum_wide >= bound_low && sum_wide < bound_high))
  else $error("servo settle: sum %0d judged %0d at limit %0d", window_sum, good_window, limit_used);

  assert property (@(posedge clk) disable iff (!rst_n) settled |-> good_run == 2'd3)
  else $error("servo settle: settled after %0d good windows", good_run);

  assert property (@(posedge clk) disable iff (!rst_n) clear |=> !settled)
  else $error("servo settle: settled right after a clear");

  assert property (@(posedge clk) disable iff (!rst_n) settled && !settled_before |-> good_before)
  else $error("servo settle: settled without a good window");

endmodule

bind abq_servo_settle abq_servo_settle_chk #(
    .SAMPLE_W(SAMPLE_W),
    .SUM_W   (SUM_W)
) u_servo_settle_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .clear      (clear),
    .take       (take),
    .taken      (taken),
    .window_done(window_done),
    .window_sum (window_sum),
    .judged     (judged),
    .good_window(good_window),
    .limit      (limit),
    .settled    (settled)
);
