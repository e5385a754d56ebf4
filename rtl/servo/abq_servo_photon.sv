// Photon-aided offset. In-gate residuals are summed in batches of
// PHOTON_COUNT, and each batch moves the pilot-to-photon offset A by the
// batch sum converted to fine units and shifted down by PHOTON_SHIFT, so
// PHOTON_COUNT = 2^PHOTON_SHIFT adds exactly the mean residual. A is
// saturated at +/-OFFSET_LIMIT fine units and held while the loop is not
// locked. PHOTON_COUNT = 0 turns the correction off.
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
    input  logic        [abq_pkg::PERIOD_W-1:0] period,
    output logic signed [                 31:0] offset
);
  import abq_pkg::*;

  localparam int unsigned SUM_W = 32;
  localparam int unsigned COUNT_W = 17;
  localparam int unsigned BATCH_PRODUCT_W = SUM_W + PERIOD_W + 1;
  localparam int unsigned OFFSET_FRAC_W = 16;
  localparam int unsigned STEP_W = 30;
  localparam int unsigned MUL_CYCLES = 2 + (BATCH_PRODUCT_W + 23) / 24;
  // Residual units are 1/4096 slot, the period is 10.22: the product has
  // 34 fraction bits of a fine unit and the offset keeps 16
  localparam int unsigned PRODUCT_SHIFT = PHASE_W + PERIOD_FRAC_W - OFFSET_FRAC_W;
  localparam logic signed [31:0] LIMIT_HIGH = 32'(OFFSET_LIMIT) <<< OFFSET_FRAC_W;
  localparam logic signed [31:0] LIMIT_LOW = -LIMIT_HIGH;

  logic [COUNT_W-1:0] count;
  logic signed [SUM_W-1:0] sum;
  logic take_second;
  logic [1:0] taken;
  logic signed [SUM_W-1:0] batch_sum;
  logic signed [SUM_W-1:0] step_sum;
  logic batch_end;
  logic batch_valid;
  logic signed [BATCH_PRODUCT_W-1:0] product;
  logic [MUL_CYCLES-1:0] product_valid;
  logic step_valid;
  logic signed [BATCH_PRODUCT_W-1:0] step;
  logic step_fits;
  logic signed [STEP_W-1:0] step_clamped;
  logic signed [STEP_W:0] offset_next;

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

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      count <= '0;
      sum <= '0;
      batch_valid <= 1'b0;
    end else begin
      batch_valid <= batch_end;
      if (batch_size == '0) begin
        count <= '0;
        sum   <= '0;
      end else if (!enable) begin
        count <= count;
      end else if (batch_end) begin
        count <= '0;
        sum   <= '0;
      end else begin
        count <= count + COUNT_W'(taken);
        sum   <= sum + step_sum;
      end
    end
    if (batch_end) begin
      batch_sum <= sum + step_sum;
    end
  end

  // Conversion to fine units, then the shift
  abq_servo_mul #(
      .A_W   (SUM_W),
      .B_W   (PERIOD_W),
      .SPREAD(1'b1)
  ) u_mul (
      .clk    (clk),
      .a      (batch_sum),
      .b      (period),
      .product(product)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      product_valid <= '0;
      step_valid <= 1'b0;
    end else begin
      product_valid <= {product_valid[MUL_CYCLES-2:0], batch_valid};
      step_valid <= product_valid[MUL_CYCLES-1];
    end
    step <= product >>> (PRODUCT_SHIFT + 32'(photon_shift));
  end

  // Bounded offset. A step past the clamp saturates the offset whatever
  // the offset was, so only the clamped step is added.
  assign step_fits = step[BATCH_PRODUCT_W-1:STEP_W-1] == '0
      || step[BATCH_PRODUCT_W-1:STEP_W-1] == '1;
  assign step_clamped = step_fits ? STEP_W'(step)
      : {step[BATCH_PRODUCT_W-1], {(STEP_W - 1) {!step[BATCH_PRODUCT_W-1]}}};
  assign offset_next = (STEP_W + 1)'(offset) + (STEP_W + 1)'(step_clamped);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      offset <= '0;
    end else if (step_valid) begin
      if (offset_next > (STEP_W + 1)'(LIMIT_HIGH)) begin
        offset <= LIMIT_HIGH;
      end else if (offset_next < (STEP_W + 1)'(LIMIT_LOW)) begin
        offset <= LIMIT_LOW;
      end else begin
        offset <= 32'(offset_next);
      end
    end
  end

endmodule
