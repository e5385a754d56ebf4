// Photon-aided offset. In-gate residuals are summed in batches of
// PHOTON_COUNT, and each batch moves the pilot-to-photon offset A by its
// sum in fine units, shifted down by PHOTON_SHIFT and weighted by the loop
// bandwidth summed over the batch's cycles, so A follows the light at a
// rate set by the loop and not by the detection rate. The weight's bound
// keeps every step within half the batch's mean residual. A saturates at
// +/-OFFSET_LIMIT fine units, holds while the loop is not locked, and
// PHOTON_COUNT = 0 turns the correction off.
module abq_servo_photon #(
    parameter int unsigned OFFSET_LIMIT = 1024
) (
    input logic clk,
    input logic rst_n,

    abq_residual_if.servo resid,

    input  logic                                clear,
    input  logic                                enable,
    input  logic        [                 15:0] photon_count,
    input  logic        [                  7:0] photon_shift,
    input  logic        [                 15:0] bandwidth,
    input  logic        [abq_pkg::PERIOD_W-1:0] period,
    output logic signed [                 31:0] offset
);
  import abq_pkg::*;

  // 65,535 residuals of +/-2048
  localparam int unsigned SUM_W = 28;
  localparam int unsigned COUNT_W = 17;

  // Batch weight: the bandwidth summed once per cycle, 2^-27 of the batch
  // sum per Hz and cycle. Its bound 2^(26 + PHOTON_SHIFT - ceil(log2
  // PHOTON_COUNT)) is half the mean residual, but never above 2^28.
  localparam int unsigned COUNT_LOG2_W = 5;
  localparam int unsigned WEIGHT_FRAC_W = 27;
  localparam int unsigned LIMIT_LOG2_MAX = 28;
  localparam int unsigned LIMIT_LOG2_W = 9;
  localparam int unsigned WEIGHT_W = LIMIT_LOG2_MAX + 1;

  // Scale = weight x period >> 24, below 2^60 >> 24
  localparam int unsigned SCALE_SHIFT = 24;
  localparam int unsigned SCALE_W = LIMIT_LOG2_MAX + PERIOD_W - SCALE_SHIFT;
  localparam int unsigned GAIN_PRODUCT_W = WEIGHT_W + 1 + PERIOD_W + 1;
  localparam int unsigned GAIN_CYCLES = 2 + (GAIN_PRODUCT_W + 23) / 24;
  localparam int unsigned STEP_PRODUCT_W = SUM_W + SCALE_W + 1;
  localparam int unsigned STEP_CYCLES = 2 + (STEP_PRODUCT_W + 23) / 24;

  // Offset with 24 fraction bits inside, 16 at the port
  localparam int unsigned OFFSET_FRAC_W = 24;
  localparam int unsigned PORT_FRAC_W = 16;
  localparam int unsigned ACC_W = $clog2(OFFSET_LIMIT) + OFFSET_FRAC_W + 2;
  localparam int unsigned STEP_W = ACC_W + 1;
  // Residuals are 1/4096 slot, the period 10.22 and the weight 0.27: the
  // step product has 37 fraction bits of a fine unit and the offset keeps 24
  localparam int unsigned STEP_SHIFT = PHASE_W + PERIOD_FRAC_W + WEIGHT_FRAC_W - SCALE_SHIFT
      - OFFSET_FRAC_W;
  localparam logic signed [ACC_W-1:0] LIMIT_HIGH = ACC_W'(OFFSET_LIMIT) <<< OFFSET_FRAC_W;
  localparam logic signed [ACC_W-1:0] LIMIT_LOW = -LIMIT_HIGH;

  logic [COUNT_W-1:0] count;
  logic signed [SUM_W-1:0] sum;
  logic take_second;
  logic [1:0] taken;
  logic signed [SUM_W-1:0] batch_sum;
  logic signed [SUM_W-1:0] step_sum;
  logic batch_end;
  logic batch_valid;
  logic [COUNT_LOG2_W-1:0] count_log2;
  logic [LIMIT_LOG2_W-1:0] limit_log2;
  logic [WEIGHT_W-1:0] weight_limit;
  logic [WEIGHT_W-1:0] weight_reach;
  logic [WEIGHT_W-1:0] weight;
  logic [WEIGHT_W-1:0] weight_sum;
  logic [WEIGHT_W-1:0] weight_next;
  logic [WEIGHT_W-1:0] batch_weight;
  // Only the scale's bits of the weight product are used
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [GAIN_PRODUCT_W-1:0] gain_product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SCALE_W-1:0] scale;
  logic signed [SUM_W-1:0] sum_line[GAIN_CYCLES];
  logic signed [STEP_PRODUCT_W-1:0] step_product;
  logic [GAIN_CYCLES+STEP_CYCLES-1:0] product_valid;
  logic step_valid;
  logic signed [STEP_PRODUCT_W-1:0] step;
  logic step_fits;
  logic signed [STEP_W-1:0] step_clamped;
  logic signed [STEP_W:0] offset_next;
  logic signed [ACC_W-1:0] accumulator;

  // Batch size and its end thresholds, registered so that no add sits in
  // front of the compares. A new PHOTON_COUNT applies one cycle later.
  logic [15:0] batch_size;
  logic signed [COUNT_W:0] size_less_one;
  logic signed [COUNT_W:0] size_less_two;
  logic signed [COUNT_W:0] count_signed;
  logic reach_zero;
  logic reach_one;
  logic reach_two;

  always_ff @(posedge clk) begin
    batch_size <= photon_count;
    size_less_one <= $signed({2'b00, photon_count}) - 1;
    size_less_two <= $signed({2'b00, photon_count}) - 2;
  end

  assign count_signed = $signed({1'b0, count});
  assign reach_zero = count >= COUNT_W'(batch_size);
  assign reach_one = count_signed >= size_less_one;
  assign reach_two = count_signed >= size_less_two;

  // Batch of residuals; lane 1 waits when only one residual is left
  assign take_second = resid.valid[1] && !(resid.valid[0] && reach_one);
  assign taken = 2'(resid.valid[0]) + 2'(take_second);

  always_comb begin
    step_sum = '0;
    if (resid.valid[0]) begin
      step_sum = step_sum + SUM_W'($signed(resid.residual[0]));
    end
    if (take_second) begin
      step_sum = step_sum + SUM_W'($signed(resid.residual[1]));
    end
  end

  assign batch_end = enable && batch_size != '0
      && (taken == 2'd0 ? reach_zero : taken == 2'd1 ? reach_one : reach_two);

  // Weight bound, a power of two, and the bits that reach it. It also
  // caps the step after a long gap in the light.
  always_comb begin
    count_log2 = '0;
    for (int bit_index = 0; bit_index < $bits(photon_count); bit_index++) begin
      if (size_less_one[bit_index]) begin
        count_log2 = COUNT_LOG2_W'(bit_index + 1);
      end
    end
  end

  assign limit_log2 = LIMIT_LOG2_W'(WEIGHT_FRAC_W - 1) + LIMIT_LOG2_W'(photon_shift)
      - LIMIT_LOG2_W'(count_log2);

  always_ff @(posedge clk) begin
    if (limit_log2 >= LIMIT_LOG2_W'(LIMIT_LOG2_MAX)) begin
      weight_limit <= WEIGHT_W'(1) << LIMIT_LOG2_MAX;
      weight_reach <= WEIGHT_W'(1) << LIMIT_LOG2_MAX;
    end else begin
      weight_limit <= WEIGHT_W'(1) << limit_log2;
      weight_reach <= ~((WEIGHT_W'(1) << limit_log2) - WEIGHT_W'(1));
    end
  end

  assign weight_sum  = weight + WEIGHT_W'(bandwidth);
  assign weight_next = (weight_sum & weight_reach) != '0 ? weight_limit : weight_sum;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      count <= '0;
      sum <= '0;
      weight <= '0;
      batch_valid <= 1'b0;
    end else begin
      batch_valid <= batch_end;
      if (batch_size == '0) begin
        count  <= '0;
        sum    <= '0;
        weight <= '0;
      end else if (!enable) begin
        count <= count;
      end else if (batch_end) begin
        count  <= '0;
        sum    <= '0;
        weight <= '0;
      end else begin
        count  <= count + COUNT_W'(taken);
        sum    <= sum + step_sum;
        weight <= weight_next;
      end
    end
    if (batch_end) begin
      batch_sum <= sum + step_sum;
      batch_weight <= weight_next;
    end
  end

  // Scale of the batch: its weight times the period
  abq_servo_mul #(
      .A_W   (WEIGHT_W + 1),
      .B_W   (PERIOD_W),
      .SPREAD(1'b1)
  ) u_gain_mul (
      .clk    (clk),
      .a      ({1'b0, batch_weight}),
      .b      (period),
      .product(gain_product)
  );

  assign scale = gain_product[SCALE_SHIFT+:SCALE_W];

  // Batch sums wait for their scale
  always_ff @(posedge clk) begin
    sum_line[0] <= batch_sum;
    for (int stage = 1; stage < GAIN_CYCLES; stage++) begin
      sum_line[stage] <= sum_line[stage-1];
    end
  end

  // Step in fine units, then the shift
  abq_servo_mul #(
      .A_W   (SUM_W),
      .B_W   (SCALE_W),
      .SPREAD(1'b1)
  ) u_step_mul (
      .clk    (clk),
      .a      (sum_line[GAIN_CYCLES-1]),
      .b      (scale),
      .product(step_product)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      product_valid <= '0;
      step_valid <= 1'b0;
    end else begin
      product_valid <= {product_valid[GAIN_CYCLES+STEP_CYCLES-2:0], batch_valid};
      step_valid <= product_valid[GAIN_CYCLES+STEP_CYCLES-1];
    end
    step <= step_product >>> (STEP_SHIFT + 32'(photon_shift));
  end

  // Bounded offset. A step past the clamp saturates the offset whatever
  // the offset was, so only the clamped step is added.
  assign step_fits = step[STEP_PRODUCT_W-1:STEP_W-1] == '0
      || step[STEP_PRODUCT_W-1:STEP_W-1] == '1;
  assign step_clamped = step_fits ? STEP_W'(step)
      : {step[STEP_PRODUCT_W-1], {(STEP_W - 1) {!step[STEP_PRODUCT_W-1]}}};
  assign offset_next = (STEP_W + 1)'(accumulator) + (STEP_W + 1)'(step_clamped);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      accumulator <= '0;
    end else if (step_valid) begin
      if (offset_next > (STEP_W + 1)'(LIMIT_HIGH)) begin
        accumulator <= LIMIT_HIGH;
      end else if (offset_next < (STEP_W + 1)'(LIMIT_LOW)) begin
        accumulator <= LIMIT_LOW;
      end else begin
        accumulator <= ACC_W'(offset_next);
      end
    end
  end

  assign offset = 32'(accumulator >>> (OFFSET_FRAC_W - PORT_FRAC_W));

endmodule
