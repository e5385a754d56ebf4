// One frequency hypothesis: an epoch that steps by its pilot period as the
// watermark passes, and the histogram bin of each pilot event against it.
// The epoch only steps once the watermark is strictly past epoch + period,
// so every later event is at or after the epoch and its phase needs at most
// one subtraction of the period. Every wide add is cut into chunks of at
// most 28 bits with registered carries, so steps are four cycles apart.
// To catch up with an old anchor, the epoch steps 16 periods at once while
// the watermark is more than 2^22 u ahead, which is more than 16 periods.
module abq_acq_nco #(
    parameter int unsigned SPAN_W  = 40,
    parameter int unsigned RECIP_W = 27,
    parameter int unsigned BIN_W   = 11
) (
    input logic clk,
    input logic rst_n,

    // Pass setup
    input logic                                             load,
    input logic [abq_pkg::TIME_W+abq_pkg::EPOCH_FRAC_W-1:0] load_epoch,
    input logic [                               SPAN_W-1:0] period,
    input logic [                              RECIP_W-1:0] recip,
    input logic                                             mark,

    // Stream
    input  abq_pkg::time_t                                             watermark,
    input  logic                                                       event_valid,
    // Only the low bits of the time reach the phase
    /* verilator lint_off UNUSEDSIGNAL */
    input  abq_pkg::time_t                                             event_time,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic           [abq_pkg::TIME_W+abq_pkg::EPOCH_FRAC_W-1:0] anchor,
    output logic                                                       behind,
    output logic                                                       bin_valid,
    output logic           [                                BIN_W-1:0] bin
);
  import abq_pkg::*;

  localparam int unsigned FIXED_W = TIME_W + EPOCH_FRAC_W;
  localparam int unsigned PHASE_INT_W = SPAN_W - EPOCH_FRAC_W + 2;
  localparam int unsigned PERIOD_INT_W = SPAN_W - EPOCH_FRAC_W;
  localparam int unsigned BIN_LSB = 32;
  localparam int unsigned SAVE_W = BIN_LSB + BIN_W;

  // Chunks of the next epoch and of the watermark compare
  localparam int unsigned CHUNK_W = 28;
  localparam int unsigned TOP_W = FIXED_W - 2 * CHUNK_W;
  localparam int unsigned PART_W = 22;
  localparam int unsigned TOP_PART_W = TIME_W - 2 * PART_W;
  localparam int unsigned LEAP_SHIFT = 4;
  localparam int unsigned LEAP_W = SPAN_W + LEAP_SHIFT;

  // Cycles without a step after a step or a load: two for the carries,
  // one for the compare, and one more for the add after a load
  localparam logic [2:0] HOLD_STEP = 3'd3;
  localparam logic [2:0] HOLD_LOAD = 3'd4;

  // Pieces of the bin product: two of the phase, three of the reciprocal
  localparam int unsigned PHASE_PIECE_W = 10;
  localparam int unsigned RECIP_PIECE_W = 9;
  localparam int unsigned PIECE_PRODUCT_W = PHASE_PIECE_W + RECIP_PIECE_W;
  localparam int unsigned PIECES = 6;

  logic [FIXED_W-1:0] epoch;
  logic [CHUNK_W-1:0] next_low;
  logic [CHUNK_W-1:0] next_mid;
  logic [TOP_W-1:0] next_top;
  logic carry_low;
  logic carry_mid;
  logic [FIXED_W-1:0] next_epoch;
  logic add_pending;
  logic [2:0] hold;
  logic passed;
  logic passed_raw;
  logic far;
  logic far_raw;
  logic [LEAP_W-1:0] stride;

  assign next_epoch = {next_top, next_mid, next_low};
  assign stride = far ? {period, LEAP_SHIFT'(0)} : LEAP_W'(period);

  // Next epoch: the period goes into the two low chunks, and the carries
  // move up one chunk per cycle
  always_ff @(posedge clk) begin
    if (load) begin
      {next_top, next_mid, next_low} <= load_epoch;
      carry_low <= 1'b0;
      carry_mid <= 1'b0;
    end else if (passed || add_pending) begin
      {carry_low, next_low} <= {1'b0, next_low} + (CHUNK_W + 1)'(stride[CHUNK_W-1:0]);
      {carry_mid, next_mid} <= {1'b0, next_mid} + (CHUNK_W + 1)'(stride[LEAP_W-1:CHUNK_W]);
    end else begin
      {carry_mid, next_mid} <= {1'b0, next_mid} + (CHUNK_W + 1)'(carry_low);
      carry_low <= 1'b0;
      next_top <= next_top + TOP_W'(carry_mid);
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      epoch <= load_epoch;
    end else if (passed) begin
      epoch <= next_epoch;
    end
  end

  always_ff @(posedge clk) begin
    if (mark) begin
      anchor <= epoch;
    end
  end

  // Watermark compare in three parts, registered. The result is one cycle
  // old, which can only delay a step because the watermark never falls.
  time_t next_time;
  logic [PART_W-1:0] mid_difference;
  logic [TOP_PART_W-1:0] top_difference;
  logic borrow_low;
  logic borrow_mid;
  logic mid_equal;
  logic mid_ones;
  logic top_sign;
  logic top_rest_zero;
  logic top_rest_ones;
  logic borrow_top;

  assign next_time = next_epoch[FIXED_W-1-:TIME_W];
  assign mid_difference = next_time[PART_W+:PART_W] - watermark[PART_W+:PART_W];
  assign top_difference = next_time[TIME_W-1-:TOP_PART_W] - watermark[TIME_W-1-:TOP_PART_W];

  always_ff @(posedge clk) begin
    borrow_low <= next_time[PART_W-1:0] < watermark[PART_W-1:0];
    borrow_mid <= next_time[PART_W+:PART_W] < watermark[PART_W+:PART_W];
    mid_equal <= mid_difference == '0;
    mid_ones <= mid_difference == '1;
    top_sign <= top_difference[TOP_PART_W-1];
    top_rest_zero <= top_difference[TOP_PART_W-2:0] == '0;
    top_rest_ones <= top_difference[TOP_PART_W-2:0] == '1;
  end

  // Passed: next_time - watermark is negative
  assign borrow_top = borrow_mid || mid_equal && borrow_low;
  assign passed_raw = borrow_top && top_rest_zero ? !top_sign : top_sign;
  assign passed = hold == '0 && passed_raw;

  // Far: the difference of the upper 38 bits is -2 or less
  assign far_raw = (borrow_mid && top_rest_zero ? !top_sign : top_sign)
      && !(mid_ones && (borrow_mid ? !top_sign && top_rest_zero : top_sign && top_rest_ones));
  assign far = hold == '0 && far_raw;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold <= '0;
      add_pending <= 1'b0;
      behind <= 1'b0;
    end else begin
      add_pending <= load;
      if (load) begin
        hold <= HOLD_LOAD;
      end else if (passed) begin
        hold <= HOLD_STEP;
      end else if (hold != '0) begin
        hold <= hold - 1'b1;
      end
      behind <= load || hold != '0 || passed;
    end
  end

  // Phase against the epoch: integer part and fraction apart
  logic [4:0] stage_valid;
  logic [EPOCH_FRAC_W-1:0] frac_raw;
  logic [PHASE_INT_W-1:0] int_raw;
  logic frac_short;
  logic [PHASE_INT_W:0] less;
  logic [PHASE_INT_W:0] less_borrow;
  logic wrap;
  logic [PHASE_INT_W-1:0] phase;
  logic [PERIOD_INT_W-1:0] period_int;

  assign period_int = period[SPAN_W-1:EPOCH_FRAC_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
      bin_valid   <= 1'b0;
    end else begin
      stage_valid <= {stage_valid[3:0], event_valid && !load};
      bin_valid   <= stage_valid[4];
    end
  end

  always_ff @(posedge clk) begin
    frac_raw <= -epoch[EPOCH_FRAC_W-1:0];
    int_raw <= event_time[PHASE_INT_W-1:0] - epoch[EPOCH_FRAC_W+:PHASE_INT_W]
        - PHASE_INT_W'(epoch[EPOCH_FRAC_W-1:0] != '0);
  end

  // One subtraction of the period where the phase reaches it
  assign frac_short = frac_raw < period[EPOCH_FRAC_W-1:0];
  assign less = {1'b0, int_raw} - (PHASE_INT_W + 1)'(period_int);
  assign less_borrow = {1'b0, int_raw} - (PHASE_INT_W + 1)'(period_int) - 1'b1;
  assign wrap = frac_short ? !less_borrow[PHASE_INT_W] : !less[PHASE_INT_W];

  always_ff @(posedge clk) begin
    if (!wrap) begin
      phase <= int_raw;
    end else if (frac_short) begin
      phase <= less_borrow[PHASE_INT_W-1:0];
    end else begin
      phase <= less[PHASE_INT_W-1:0];
    end
  end

  // Bin = (phase x recip) >> 32: six piece products, a carry-save sum of
  // the 43 bits that reach the bin, the carry out of the low 32 bits, then
  // the bin bits
  logic [PIECE_PRODUCT_W-1:0] piece[PIECES];
  logic [SAVE_W-1:0] term[PIECES];
  logic [SAVE_W-1:0] save_sum;
  logic [SAVE_W-1:0] save_carry;
  // Only the carry out of the low part is kept
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BIN_LSB:0] low_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic low_carry;
  logic [BIN_W-1:0] high_sum;

  always_ff @(posedge clk) begin
    for (int a = 0; a < 2; a++) begin
      for (int r = 0; r < 3; r++) begin
        piece[3*a+r] <= PIECE_PRODUCT_W'(PHASE_PIECE_W'(phase >> (a * PHASE_PIECE_W)))
            * PIECE_PRODUCT_W'(RECIP_PIECE_W'(recip >> (r * RECIP_PIECE_W)));
      end
    end
  end

  always_comb begin
    for (int a = 0; a < 2; a++) begin
      for (int r = 0; r < 3; r++) begin
        term[3*a+r] = SAVE_W'(piece[3*a+r]) << (a * PHASE_PIECE_W + r * RECIP_PIECE_W);
      end
    end
  end

  always_ff @(posedge clk) begin
    logic [SAVE_W-1:0] sum_a;
    logic [SAVE_W-1:0] carry_a;
    logic [SAVE_W-1:0] sum_b;
    logic [SAVE_W-1:0] carry_b;
    logic [SAVE_W-1:0] sum_c;
    logic [SAVE_W-1:0] carry_c;

    // Three levels of 3:2 compressors
    sum_a = term[0] ^ term[1] ^ term[2];
    carry_a = (term[0] & term[1] | term[0] & term[2] | term[1] & term[2]) << 1;
    sum_b = term[3] ^ term[4] ^ term[5];
    carry_b = (term[3] & term[4] | term[3] & term[5] | term[4] & term[5]) << 1;
    sum_c = sum_a ^ carry_a ^ sum_b;
    carry_c = (sum_a & carry_a | sum_a & sum_b | carry_a & sum_b) << 1;
    save_sum <= sum_c ^ carry_c ^ carry_b;
    save_carry <= (sum_c & carry_c | sum_c & carry_b | carry_c & carry_b) << 1;
  end

  assign low_sum = {1'b0, save_sum[BIN_LSB-1:0]} + {1'b0, save_carry[BIN_LSB-1:0]};

  always_ff @(posedge clk) begin
    low_carry <= low_sum[BIN_LSB];
    high_sum  <= save_sum[BIN_LSB+:BIN_W] + save_carry[BIN_LSB+:BIN_W];
    bin       <= high_sum + BIN_W'(low_carry);
  end

endmodule
