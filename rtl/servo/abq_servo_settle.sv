// Settle detector of the pull-in. The measured phase errors are summed over
// windows of 256 pilots, and a window whose mean lies within the settle limit
// extends a run of good windows, any other window ends it. The loop may
// declare lock only while the last three windows were good, so a loop that
// still rings from a step of the pilot path is not called locked. Each stage
// is registered: the sum, the compare of the mean and the run.
module abq_servo_settle #(
    parameter int unsigned ERR_W = 38,
    parameter int unsigned ERR_FRAC_W = 16
) (
    input logic clk,
    input logic rst_n,

    input logic                    clear,
    input logic                    sample,
    input logic signed [ERR_W-1:0] error,
    input logic        [      7:0] limit,

    output logic settled
);

  localparam int unsigned WINDOW_LOG2 = 8;
  localparam int unsigned WINDOWS = 3;
  localparam int unsigned RUN_W = 2;
  localparam int unsigned KEEP_FRAC_W = 4;
  localparam int unsigned SAMPLE_W = ERR_W - (ERR_FRAC_W - KEEP_FRAC_W);
  localparam int unsigned SUM_W = SAMPLE_W + WINDOW_LOG2;

  logic take;
  logic signed [SAMPLE_W-1:0] taken;
  logic [WINDOW_LOG2-1:0] count;
  logic signed [SUM_W-1:0] sum;
  logic signed [SUM_W-1:0] sum_next;
  logic window_done;
  logic signed [SUM_W-1:0] window_sum;
  logic signed [SAMPLE_W-1:0] mean;
  logic signed [SAMPLE_W-1:0] limit_high;
  logic signed [SAMPLE_W-1:0] limit_low;
  logic judged;
  logic good_window;
  logic [RUN_W-1:0] run;

  // Sample, with four fraction bits kept
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      take <= 1'b0;
    end else begin
      take <= sample;
    end
    taken <= SAMPLE_W'(error >>> (ERR_FRAC_W - KEEP_FRAC_W));
  end

  // Window sum
  assign sum_next = sum + SUM_W'(taken);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      count <= '0;
      sum <= '0;
      window_done <= 1'b0;
    end else begin
      window_done <= take && count == '1;
      if (take) begin
        count <= count + 1'b1;
        sum   <= count == '1 ? '0 : sum_next;
      end
    end
    if (take && count == '1) begin
      window_sum <= sum_next;
    end
  end

  // Mean against the limit. The limit's bounds are registered so that each
  // compare is a single carry chain.
  assign mean = SAMPLE_W'(window_sum >>> WINDOW_LOG2);

  always_ff @(posedge clk) begin
    limit_high <= SAMPLE_W'({limit, KEEP_FRAC_W'(0)});
    limit_low  <= -SAMPLE_W'({limit, KEEP_FRAC_W'(0)});
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      judged <= 1'b0;
    end else begin
      judged <= window_done;
    end
    if (window_done) begin
      good_window <= mean <= limit_high && mean >= limit_low;
    end
  end

  // Run of good windows
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      run <= '0;
    end else if (judged) begin
      run <= !good_window ? '0 : run == RUN_W'(WINDOWS) ? run : run + 1'b1;
    end
  end

  assign settled = run == RUN_W'(WINDOWS);

endmodule
