// Harness of the servo's saturating accumulator step. The limits are taken
// once, the accumulator then takes any step every cycle.
module abq_servo_sat_formal #(
    parameter bit SIGNED = 1'b1
) (
    input logic               clk,
    input logic signed [65:0] step,
    input logic        [63:0] low,
    input logic        [63:0] high
);

  logic started = 1'b0;
  logic [63:0] limit_low;
  logic [63:0] limit_high;
  logic [63:0] acc;
  logic [63:0] next;
  logic signed [65:0] acc_wide;
  logic signed [65:0] next_wide;
  logic signed [65:0] low_wide;
  logic signed [65:0] high_wide;
  logic signed [66:0] sum;

  abq_servo_sat #(
      .WIDTH (64),
      .SIGNED(SIGNED)
  ) u_sat (
      .value(acc),
      .step (step),
      .low  (limit_low),
      .high (limit_high),
      .next (next)
  );

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (!started) begin
      limit_low <= low;
      limit_high <= high;
      acc <= low;
    end else begin
      acc <= next;
    end
  end

  assign acc_wide = SIGNED ? {{2{acc[63]}}, acc} : {2'b00, acc};
  assign next_wide = SIGNED ? {{2{next[63]}}, next} : {2'b00, next};
  assign low_wide = SIGNED ? {{2{limit_low[63]}}, limit_low} : {2'b00, limit_low};
  assign high_wide = SIGNED ? {{2{limit_high[63]}}, limit_high} : {2'b00, limit_high};
  assign sum = 67'(acc_wide) + 67'(step);

  // Limits in order
  always_comb begin
    if (!started) begin
      assume (SIGNED ? $signed(low) <= $signed(high) : low <= high);
    end
  end

  // Inside the limits, in the direction of the step, exact when not clamped
  always_comb begin
    if (started) begin
      assert (acc_wide >= low_wide && acc_wide <= high_wide);
      assert (next_wide >= low_wide && next_wide <= high_wide);
      assert (step < 0 || next_wide >= acc_wide);
      assert (step >= 0 || next_wide <= acc_wide);
      assert (sum > high_wide || sum < low_wide || next_wide == sum);
    end
  end

endmodule
