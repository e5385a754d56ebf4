// Arithmetic of the pilot acquisition on one shared divider and one shared
// multiplier. At the start it finds the bin reciprocal. After the coarse
// passes it interpolates the winner and places the anchor of the final
// pass, and after the final pass it turns the winner's drift into the
// result period, its offset in ppb and the result epoch.
module abq_acq_solve (
    input logic clk,
    input logic rst_n,

    // Sequence
    input abq_acq_pkg::acq_state_e                                state,
    input logic                                                   op_started,
    input logic                                                   start,
    input logic                                                   fine,
    input logic                                                   clear_first,
    input logic                    [       abq_pkg::PERIOD_W-1:0] period_q,
    input logic                    [     abq_acq_pkg::SPAN_W-1:0] pilot_period,
    input logic                    [     abq_acq_pkg::STEP_W-1:0] step,
    input abq_pkg::time_t                                         pass_mid,

    // Winner
    input logic signed    [ abq_acq_pkg::SCORE_W-1:0] best_peak,
    input logic signed    [ abq_acq_pkg::SCORE_W-1:0] best_left,
    input logic signed    [ abq_acq_pkg::SCORE_W-1:0] best_right,
    input logic           [   abq_acq_pkg::BIN_W-1:0] best_bin,
    input logic signed    [abq_acq_pkg::OFFSET_W-1:0] best_offset,
    input logic           [ abq_acq_pkg::FIXED_W-1:0] best_epoch,
    input abq_pkg::time_t                             best_mid,

    output logic                                   recip_ready,
    output logic        [abq_acq_pkg::BIN_RECIP_W-1:0] bin_recip,
    output logic                                   op_finished,
    output logic        [abq_acq_pkg::FIXED_W-1:0] anchor,
    output logic        [abq_acq_pkg::FIXED_W-1:0] result_epoch,
    output logic        [   abq_pkg::PERIOD_W-1:0] result_period,
    output logic signed [                    31:0] freq_ppb
);
  import abq_pkg::*;
  import abq_acq_pkg::*;

  // Divider and multiplier shared by every step that needs one
  localparam int unsigned DIV_NUM_W = 64;
  localparam int unsigned DIV_DEN_W = 46;
  localparam int unsigned MUL_A_W = SPAN_W;
  localparam int unsigned MUL_B_W = 32;
  localparam int unsigned MUL_P_W = MUL_A_W + MUL_B_W;

  // Bin reciprocal: bin = (phase x floor(2^57 / SLOT_PERIOD)) >> 32
  localparam int unsigned RECIP_SHIFT = 57;

  // Frequency from the drift: SLOT_PERIOD x (phase >> 8) / (cycles << 26)
  localparam int unsigned DRIFT_DROP = 8;
  localparam int unsigned DRIFT_SCALE = 26;
  localparam int unsigned DRIFT_CYCLES_W = DIV_DEN_W - DRIFT_SCALE;
  localparam logic [MUL_A_W-1:0] PPB_SCALE = MUL_A_W'(1_000_000_000);

  logic div_start;
  logic [DIV_NUM_W-1:0] div_numerator;
  logic [DIV_DEN_W-1:0] div_denominator;
  logic div_busy;
  logic div_done;
  logic [DIV_NUM_W-1:0] div_quotient;
  logic mul_start;
  logic [MUL_A_W-1:0] mul_multiplicand;
  logic [MUL_B_W-1:0] mul_multiplier;
  logic mul_busy;
  logic mul_done;
  // No product here needs more than 64 bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MUL_P_W-1:0] mul_product;
  /* verilator lint_on UNUSEDSIGNAL */

  abq_acq_div #(
      .NUM_W(DIV_NUM_W),
      .DEN_W(DIV_DEN_W)
  ) u_div (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (div_start),
      .numerator  (div_numerator),
      .denominator(div_denominator),
      .busy       (div_busy),
      .done       (div_done),
      .quotient   (div_quotient)
  );

  abq_acq_mul #(
      .A_W(MUL_A_W),
      .B_W(MUL_B_W)
  ) u_mul (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (mul_start),
      .multiplicand(mul_multiplicand),
      .multiplier  (mul_multiplier),
      .busy        (mul_busy),
      .done        (mul_done),
      .product     (mul_product)
  );

  // Bin reciprocal
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      recip_ready <= 1'b0;
    end else if (state == ACQ_CLEAR && div_done) begin
      recip_ready <= 1'b1;
    end
    if (state == ACQ_CLEAR && div_done) begin
      if (div_quotient[DIV_NUM_W-1:BIN_RECIP_W] != '0) begin
        bin_recip <= '1;
      end else begin
        bin_recip <= div_quotient[BIN_RECIP_W-1:0];
      end
    end
  end

  // Parabolic interpolation: delta = (r - l) / (2 (2c - l - r)) bins
  logic signed [SCORE_W+1:0] curve;
  logic signed [SCORE_W:0] slope;
  logic [SCORE_W:0] slope_size;
  logic signed [SUB_W:0] delta;
  logic [POS_W-1:0] position;
  logic [POS_W-1:0] position_size;
  logic position_negative;

  assign curve = (SCORE_W + 2)'(best_peak) * 4 - ((SCORE_W + 2)'(best_left) <<< 1)
      - ((SCORE_W + 2)'(best_right) <<< 1);
  assign slope = (SCORE_W + 1)'(best_right) - (SCORE_W + 1)'(best_left);
  assign slope_size = slope < 0 ? -slope : slope;

  always_ff @(posedge clk) begin
    logic [SUB_W:0] size;
    if (state == ACQ_SELECT) begin
      delta <= '0;
    end else if (state == ACQ_INTERP && div_done) begin
      size = div_quotient > DIV_NUM_W'(DELTA_MAX) ? (SUB_W + 1)'(DELTA_MAX)
                                                   : (SUB_W + 1)'(div_quotient);
      delta <= slope < 0 ? -$signed(size) : $signed(size);
    end
  end

  // Bin under the centre tap, at the middle of the bin, plus the fraction.
  // In the final pass the position is a signed drift from the anchor.
  assign position = {best_bin - BIN_W'(PREROLL - CENTRE_TAP), SUB_W'(DELTA_MAX)} + POS_W'(delta);
  assign position_negative = fine && position[POS_W-1];
  assign position_size = position_negative ? -position : position;

  // Phase of the position, then the drift rate and its rate in ppb
  logic [SPAN_W-1:0] phase;
  logic [PERIOD_W-1:0] drift;
  logic [PERIOD_W-1:0] period_change;
  logic period_change_negative;
  logic [DRIFT_CYCLES_W-1:0] drift_cycles;
  time_t coarse_mid;
  // The gap between the two middles is far below 2^20 cycles
  /* verilator lint_off UNUSEDSIGNAL */
  time_t mid_gap;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [SKEW_PRODUCT_W-1:0] result_skew;
  logic [PERIOD_W-1:0] coarse_period;
  logic [PERIOD_W-1:0] frequency_size;

  assign mid_gap = pass_mid - coarse_mid;
  assign drift_cycles = mid_gap[FINE_W+:DRIFT_CYCLES_W];
  assign result_skew = best_offset * $signed({1'b0, step}) + SKEW_PRODUCT_W'(1 << 15);
  assign coarse_period = period_q + PERIOD_W'(result_skew >>> 16);

  always_comb begin
    mul_start = 1'b0;
    mul_multiplicand = pilot_period;
    mul_multiplier = MUL_B_W'(position_size);
    div_start = 1'b0;
    div_numerator = DIV_NUM_W'(1) << RECIP_SHIFT;
    div_denominator = DIV_DEN_W'(period_q);
    case (state)
      ACQ_CLEAR: begin
        div_start = clear_first;
      end
      ACQ_INTERP: begin
        div_start = !op_started && curve > 0;
        div_numerator = DIV_NUM_W'(slope_size) << SUB_W;
        div_denominator = DIV_DEN_W'(curve);
      end
      ACQ_PLACE: begin
        mul_start = !op_started;
      end
      ACQ_SCALE: begin
        mul_start = !op_started;
        mul_multiplicand = MUL_A_W'(period_q);
        mul_multiplier = MUL_B_W'(phase >> DRIFT_DROP);
      end
      ACQ_RATE: begin
        div_start = !op_started;
        div_numerator = DIV_NUM_W'(mul_product);
        div_denominator = {drift_cycles, DRIFT_SCALE'(0)};
      end
      ACQ_PPB_SCALE: begin
        mul_start = !op_started;
        mul_multiplicand = PPB_SCALE;
        mul_multiplier = period_change;
      end
      ACQ_PPB_RATE: begin
        div_start = !op_started;
        div_numerator = DIV_NUM_W'(mul_product);
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (state == ACQ_PLACE && mul_done) begin
      phase <= mul_product[POS_W+:SPAN_W];
    end
    if (state == ACQ_RATE && div_done) begin
      drift <= div_quotient[DIV_NUM_W-1:PERIOD_W-1] != '0 ? {1'b0, {(PERIOD_W - 1) {1'b1}}}
                                                           : div_quotient[PERIOD_W-1:0];
    end
    if (state == ACQ_PPB_RATE && div_done) begin
      frequency_size <= div_quotient[PERIOD_W-1:0];
    end
  end

  assign result_period = position_negative ? coarse_period - drift : coarse_period + drift;
  assign period_change_negative = $signed(result_period - period_q) < 0;
  assign period_change = period_change_negative ? period_q - result_period
                                                : result_period - period_q;
  assign freq_ppb = period_change_negative ? -frequency_size : frequency_size;

  // Anchor of the final pass: the coarse winner's pilot position. The add
  // runs all the time and is read at the load, nine set-up cycles later.
  logic [SPAN_W-1:0] coarse_phase;

  always_ff @(posedge clk) begin
    if (state == ACQ_PLACE && mul_done && !fine) begin
      coarse_phase <= mul_product[POS_W+:SPAN_W];
      coarse_mid <= best_mid;
    end
  end

  abq_acq_add #(
      .WIDTH(FIXED_W)
  ) u_anchor_add (
      .clk     (clk),
      .a       (best_epoch),
      .b       (FIXED_W'(coarse_phase)),
      .carry_in(1'b0),
      .sum     (anchor)
  );

  // Result epoch: the final winner's pilot position at the middle of its
  // dwell. It is some hundred pilot periods old, which the servo steps over
  // with the new period. The phase is final from the place step on, many
  // cycles before the hand-off reads the sum.
  abq_acq_add #(
      .WIDTH(FIXED_W)
  ) u_result_add (
      .clk     (clk),
      .a       (best_epoch),
      .b       (position_negative ? ~FIXED_W'(phase) : FIXED_W'(phase)),
      .carry_in(position_negative),
      .sum     (result_epoch)
  );

  // Operation status
  always_comb begin
    case (state)
      ACQ_INTERP: op_finished = op_started && !div_busy && !div_start;
      ACQ_RATE, ACQ_PPB_RATE: op_finished = op_started && !div_busy && !div_start;
      ACQ_PLACE, ACQ_SCALE, ACQ_PPB_SCALE: op_finished = op_started && !mul_busy && !mul_start;
      default: op_finished = 1'b0;
    endcase
  end

endmodule
