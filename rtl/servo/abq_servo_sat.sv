// Saturating accumulator step: value + step, clamped to [low, high]
module abq_servo_sat #(
    parameter int unsigned WIDTH  = 64,
    parameter bit          SIGNED = 1'b1
) (
    input  logic        [WIDTH-1:0] value,
    input  logic signed [WIDTH+1:0] step,
    input  logic        [WIDTH-1:0] low,
    input  logic        [WIDTH-1:0] high,
    output logic        [WIDTH-1:0] next
);

  logic signed [WIDTH+2:0] value_wide;
  logic signed [WIDTH+2:0] low_wide;
  logic signed [WIDTH+2:0] high_wide;
  logic signed [WIDTH+2:0] sum;

  // Operands widened by three bits, so neither the sum nor a compare can wrap
  // SIGNED is a parameter, so each instance takes one arm of these selects for good
  /* verilator coverage_off */
  assign value_wide = SIGNED ? {{3{value[WIDTH-1]}}, value} : {3'b000, value};
  assign low_wide = SIGNED ? {{3{low[WIDTH-1]}}, low} : {3'b000, low};
  assign high_wide = SIGNED ? {{3{high[WIDTH-1]}}, high} : {3'b000, high};
  /* verilator coverage_on */
  assign sum = value_wide + {step[WIDTH+1], step};

  always_comb begin
    if (sum > high_wide) begin
      next = high;
    end else if (sum < low_wide) begin
      next = low;
    end else begin
      next = sum[WIDTH-1:0];
    end
  end

endmodule
