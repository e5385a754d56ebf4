// Loop gains and the bandwidth gear. A restart puts the gear at
// max(BW_HZ, 8 kHz) for the pull-in hold, and after lock the bandwidth
// halves stage by stage down to BW_HZ. Each gear change recomputes Kp and Ki on one
// shift-add multiplier (about 70 cycles), and the old gains stay in use
// until the new pair is ready. Hold times are measured by summing the gear
// bandwidth once per pilot, so no reciprocal of the bandwidth is needed.
module abq_servo_gain (
    input logic clk,
    input logic rst_n,

    input logic        restart,
    input logic        lock,
    input logic        tick,
    input logic [15:0] bw_hz,

    output logic [31:0] kp,
    output logic [31:0] ki,
    output logic        hold_done,
    output logic [15:0] bandwidth
);

  localparam int unsigned BW_W = 16;
  localparam int unsigned ACC_W = 64;
  localparam int unsigned HALF_W = ACC_W / 2;
  localparam int unsigned HOLD_W = 32;
  localparam logic [BW_W-1:0] PULL_IN_BW = 16'd8000;
  // Kp = 2 zeta wn Tp (Q0.32) and Ki = (wn Tp)^2 / 256 (Q0.48), zeta 0.7071,
  // Tp = 102.4 ns; both constants carry 16 more fraction bits
  localparam logic [ACC_W-1:0] KP_SCALE = 64'd256114764;
  localparam logic [ACC_W-1:0] KI_SCALE = 64'd29829;
  localparam int unsigned SCALE_SHIFT = 16;
  // Sum of the gear bandwidth over the hold, 5 / (zeta wn) and 3 / (zeta wn)
  localparam logic [HOLD_W-1:0] PULL_IN_HOLD = 32'd10990189;
  localparam logic [HOLD_W-1:0] STAGE_HOLD = 32'd6594114;

  typedef enum logic [1:0] {
    GEAR_PULL_IN,
    GEAR_STEP,
    GEAR_FINAL
  } gear_e;

  typedef enum logic [2:0] {
    CALC_IDLE,
    CALC_KP,
    CALC_SQUARE,
    CALC_KI,
    CALC_DONE
  } calc_e;

  gear_e gear;
  calc_e calc;
  logic [BW_W-1:0] gear_bw;
  logic [BW_W-1:0] next_bw;
  logic [HOLD_W-1:0] hold_sum;
  logic hold_reached;
  logic change;
  logic [BW_W-1:0] change_bw;
  logic [BW_W-1:0] calc_bw;
  logic calc_pending;
  logic [ACC_W-1:0] multiplicand;
  logic [ACC_W-1:0] multiplier;
  logic [ACC_W-1:0] product;
  logic [HALF_W-1:0] product_low;
  logic [HALF_W-1:0] product_high;
  logic product_carry;
  logic [31:0] kp_new;

  // Gear schedule
  assign bandwidth = gear_bw;
  assign next_bw = (gear_bw >> 1) > bw_hz ? gear_bw >> 1 : bw_hz;
  assign hold_reached = hold_sum >= (gear == GEAR_PULL_IN ? PULL_IN_HOLD : STAGE_HOLD);

  always_comb begin
    change = 1'b0;
    change_bw = gear_bw;
    if (restart) begin
      change = 1'b1;
      change_bw = bw_hz > PULL_IN_BW ? bw_hz : PULL_IN_BW;
    end else if (lock && gear == GEAR_PULL_IN) begin
      change = 1'b1;
      change_bw = next_bw;
    end else if (gear == GEAR_STEP && tick && hold_reached) begin
      change = 1'b1;
      change_bw = next_bw;
    end else if (gear == GEAR_FINAL && bw_hz != gear_bw) begin
      change = 1'b1;
      change_bw = bw_hz;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gear <= GEAR_FINAL;
      gear_bw <= '0;
      hold_sum <= '0;
      hold_done <= 1'b0;
    end else begin
      if (change) begin
        gear_bw  <= change_bw;
        hold_sum <= '0;
        if (restart) begin
          gear <= GEAR_PULL_IN;
          hold_done <= 1'b0;
        end else begin
          gear <= change_bw == bw_hz ? GEAR_FINAL : GEAR_STEP;
        end
      end else if (tick && !hold_reached) begin
        hold_sum <= hold_sum + HOLD_W'(gear_bw);
      end
      if (gear == GEAR_PULL_IN && hold_reached) begin
        hold_done <= 1'b1;
      end
    end
  end

  // Shift-add multiplier, one multiplier bit per cycle. A change while a
  // calculation runs is held and started when the engine is free. The
  // carry out of the low half reaches the high half one step later.
  assign product = {product_high + HALF_W'(product_carry), product_low};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      calc <= CALC_IDLE;
      calc_pending <= 1'b0;
      kp <= '0;
      ki <= '0;
    end else begin
      if (change) begin
        calc_pending <= 1'b1;
        calc_bw <= change_bw;
      end
      case (calc)
        CALC_IDLE: begin
          if (calc_pending && !change) begin
            calc_pending <= 1'b0;
            calc <= CALC_KP;
            multiplicand <= KP_SCALE;
            multiplier <= ACC_W'(calc_bw);
            product_low <= '0;
            product_high <= '0;
            product_carry <= 1'b0;
          end
        end
        CALC_KP: begin
          if (multiplier == '0) begin
            kp_new <= 32'(product >> SCALE_SHIFT);
            calc <= CALC_SQUARE;
            multiplicand <= ACC_W'(calc_bw);
            multiplier <= ACC_W'(calc_bw);
            product_low <= '0;
            product_high <= '0;
            product_carry <= 1'b0;
          end
        end
        CALC_SQUARE: begin
          if (multiplier == '0) begin
            calc <= CALC_KI;
            multiplicand <= KI_SCALE;
            multiplier <= product;
            product_low <= '0;
            product_high <= '0;
            product_carry <= 1'b0;
          end
        end
        CALC_KI: begin
          if (multiplier == '0) begin
            calc <= CALC_DONE;
          end
        end
        default: begin
          kp   <= kp_new;
          ki   <= 32'(product >> SCALE_SHIFT);
          calc <= CALC_IDLE;
        end
      endcase
      if ((calc == CALC_KP || calc == CALC_SQUARE || calc == CALC_KI) && multiplier != '0) begin
        if (multiplier[0]) begin
          {product_carry, product_low} <= {1'b0, product_low} + {1'b0, multiplicand[HALF_W-1:0]};
          product_high <= product_high + multiplicand[ACC_W-1:HALF_W] + HALF_W'(product_carry);
        end else begin
          product_carry <= 1'b0;
          product_high  <= product_high + HALF_W'(product_carry);
        end
        multiplicand <= multiplicand << 1;
        multiplier   <= multiplier >> 1;
      end
    end
  end

endmodule
