// One frequency hypothesis: an epoch that steps by its pilot period as the
// watermark passes, and the histogram bin of each pilot event against it.
// The epoch only steps once the watermark is strictly past epoch + period,
// so every later event is at or after the epoch and its phase needs at most
// one subtraction of the period.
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
  localparam int unsigned PHASE_FULL_W = PHASE_INT_W + EPOCH_FRAC_W;
  localparam int unsigned BIN_PRODUCT_W = PHASE_INT_W + RECIP_W;
  localparam int unsigned BIN_LSB = 32;

  logic [FIXED_W-1:0] epoch;
  logic [FIXED_W-1:0] next_epoch;
  logic passed;

  // Epoch step
  assign passed = time_before(next_epoch[FIXED_W-1-:TIME_W], watermark);
  assign behind = passed;

  always_ff @(posedge clk) begin
    if (load) begin
      epoch <= load_epoch;
      next_epoch <= load_epoch + FIXED_W'(period);
    end else if (passed) begin
      epoch <= next_epoch;
      next_epoch <= next_epoch + FIXED_W'(period);
    end
  end

  always_ff @(posedge clk) begin
    if (mark) begin
      anchor <= epoch;
    end
  end

  // Phase against the epoch
  logic [2:0] stage_valid;
  logic [PHASE_FULL_W-1:0] phase_raw;
  // The bin needs neither the fraction nor the product's outer bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PHASE_FULL_W-1:0] phase;
  logic [BIN_PRODUCT_W-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
      bin_valid   <= 1'b0;
    end else begin
      stage_valid <= {stage_valid[1:0], event_valid && !load};
      bin_valid   <= stage_valid[2];
    end
  end

  always_ff @(posedge clk) begin
    phase_raw <= {event_time[PHASE_INT_W-1:0], EPOCH_FRAC_W'(0)} - epoch[PHASE_FULL_W-1:0];

    if (phase_raw >= PHASE_FULL_W'(period)) begin
      phase <= phase_raw - PHASE_FULL_W'(period);
    end else begin
      phase <= phase_raw;
    end

    product <= phase[PHASE_FULL_W-1-:PHASE_INT_W] * recip;

    bin <= product[BIN_LSB+:BIN_W];
  end

endmodule
