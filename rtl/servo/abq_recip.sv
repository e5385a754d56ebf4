// Slot-period reciprocal R = floor(2^63 / period) by Newton-Raphson.
// A start latches the period. A seed from a 64-entry table of lower bounds
// is refined by three iterations x += x * (1 - period * x) on one 32 x 8
// multiplier that takes five cycles per product. A last product checks
// R * period <= 2^63 < (R + 1) * period and moves R by one where needed.
// Done comes 45 cycles after the start, or 2 when R saturates.
module abq_recip (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         start,
    input  logic [abq_pkg::PERIOD_W-1:0] period_in,
    output logic                         busy,
    output logic                         done,
    output logic [abq_pkg::PERIOD_W-1:0] period,
    output logic [ abq_pkg::RECIP_W-1:0] recip
);
  import abq_pkg::*;

  localparam int unsigned WORD_W = 32;
  localparam int unsigned WIDE_W = 2 * WORD_W;
  localparam int unsigned DIGIT_W = 8;
  localparam int unsigned DIGITS = WORD_W / DIGIT_W;
  localparam int unsigned PARTIAL_W = WORD_W + DIGIT_W;
  localparam int unsigned SEED_INDEX_W = 6;
  localparam int unsigned SEED_W = 9;
  localparam int unsigned SEED_SHIFT = WORD_W - SEED_W;
  localparam int unsigned ITERATIONS = 3;
  localparam int unsigned ERROR_SHIFT = 26;
  localparam int unsigned STEP_SHIFT = 37;
  localparam logic [WIDE_W-1:0] ONE = WIDE_W'(1) << (WIDE_W - 1);
  localparam logic [PERIOD_W-1:0] PERIOD_MIN = (PERIOD_W'(1) << (PERIOD_W - 1)) + PERIOD_W'(1);

  // Lower bounds of 1 / t on each 1/128 interval of t = period / 2^32, 1.8 format
  // verilog_format: off
  localparam logic [2**SEED_INDEX_W-1:0][SEED_W-1:0] SEED = {
    9'd256, 9'd258, 9'd260, 9'd262, 9'd264, 9'd266, 9'd268, 9'd270,
    9'd273, 9'd275, 9'd277, 9'd280, 9'd282, 9'd284, 9'd287, 9'd289,
    9'd292, 9'd295, 9'd297, 9'd300, 9'd303, 9'd306, 9'd309, 9'd312,
    9'd315, 9'd318, 9'd321, 9'd324, 9'd327, 9'd330, 9'd334, 9'd337,
    9'd341, 9'd344, 9'd348, 9'd352, 9'd356, 9'd360, 9'd364, 9'd368,
    9'd372, 9'd376, 9'd381, 9'd385, 9'd390, 9'd394, 9'd399, 9'd404,
    9'd409, 9'd414, 9'd420, 9'd425, 9'd431, 9'd436, 9'd442, 9'd448,
    9'd455, 9'd461, 9'd468, 9'd474, 9'd481, 9'd489, 9'd496, 9'd504
  };
  // verilog_format: on

  typedef enum logic [3:0] {
    IDLE,
    SEED_LOAD,
    PRODUCT_ERROR,
    ERROR_TERM,
    PRODUCT_STEP,
    APPLY_STEP,
    PRODUCT_CHECK,
    CHECK,
    FINISH
  } state_e;

  state_e state;
  logic [$clog2(ITERATIONS+1)-1:0] iterations_left;
  logic [$clog2(DIGITS+1)-1:0] step;
  logic multiplying;
  logic product_done;
  logic [WORD_W-1:0] estimate;
  logic [WORD_W-1:0] seed;
  logic [WORD_W-1:0] stepped;
  logic [WORD_W-1:0] mul_a;
  logic [WORD_W-1:0] mul_b;
  logic [PARTIAL_W-1:0] partial;
  logic [WIDE_W-1:0] product;
  logic [WORD_W-1:0] error_term;

  assign seed = {SEED[period[WORD_W-2-:SEED_INDEX_W]], {SEED_SHIFT{1'b0}}};
  assign stepped = estimate + WORD_W'(product >> STEP_SHIFT);
  assign error_term = WORD_W'((ONE - product) >> ERROR_SHIFT);

  // Sequential multiplier, most significant digit first
  assign multiplying = state inside {PRODUCT_ERROR, PRODUCT_STEP, PRODUCT_CHECK};
  assign product_done = step == DIGITS[$bits(step)-1:0];

  always_ff @(posedge clk) begin
    if (multiplying) begin
      partial <= mul_a * mul_b[WORD_W-1-:DIGIT_W];
      mul_b   <= mul_b << DIGIT_W;
      product <= step == '0 ? '0 : (product << DIGIT_W) + WIDE_W'(partial);
    end

    // Operands of the next product
    case (state)
      SEED_LOAD: begin
        mul_a <= period;
        mul_b <= seed;
      end
      ERROR_TERM: begin
        mul_a <= estimate;
        mul_b <= error_term;
      end
      APPLY_STEP: begin
        mul_a <= period;
        mul_b <= stepped;
      end
      default: ;
    endcase
  end

  // Sequencing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= IDLE;
      step <= '0;
      iterations_left <= '0;
      done <= 1'b0;
    end else begin
      done <= 1'b0;
      step <= multiplying && !product_done ? step + 1'b1 : '0;
      case (state)
        IDLE: begin
          if (start) begin
            state <= period_in < PERIOD_MIN ? FINISH : SEED_LOAD;
          end
        end
        SEED_LOAD: begin
          state <= PRODUCT_ERROR;
          iterations_left <= ITERATIONS[$bits(iterations_left)-1:0];
        end
        PRODUCT_ERROR: if (product_done) state <= ERROR_TERM;
        ERROR_TERM: state <= PRODUCT_STEP;
        PRODUCT_STEP: if (product_done) state <= APPLY_STEP;
        APPLY_STEP: begin
          iterations_left <= iterations_left - 1'b1;
          state <= iterations_left == 1 ? PRODUCT_CHECK : PRODUCT_ERROR;
        end
        PRODUCT_CHECK: if (product_done) state <= CHECK;
        CHECK: state <= FINISH;
        FINISH: begin
          state <= IDLE;
          done  <= 1'b1;
        end
        // Never taken, because the state is reset and only given named values
        /* verilator coverage_off */
        default: state <= IDLE;
        /* verilator coverage_on */
      endcase
    end
  end

  // Estimate and result; a period too small for 32 bits saturates R
  always_ff @(posedge clk) begin
    case (state)
      IDLE: begin
        if (start) begin
          period <= period_in;
          recip  <= '1;
        end
      end
      SEED_LOAD: estimate <= seed;
      APPLY_STEP: estimate <= stepped;
      CHECK: begin
        if (product > ONE) begin
          recip <= estimate - 1'b1;
        end else if (product + WIDE_W'(period) <= ONE) begin
          recip <= estimate + 1'b1;
        end else begin
          recip <= estimate;
        end
      end
      default: ;
    endcase
  end

  assign busy = state != IDLE;

endmodule
