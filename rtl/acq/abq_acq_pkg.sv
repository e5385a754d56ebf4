// Sizes and states shared by the pilot acquisition modules
package abq_acq_pkg;

  // Hypotheses and histograms
  localparam int unsigned HYPOTHESES = 8;
  localparam int unsigned HYP_W = $clog2(HYPOTHESES);
  localparam int unsigned BINS = 2048;
  localparam int unsigned BIN_W = $clog2(BINS);
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned QUEUE = 4;

  // Template and scan
  localparam int unsigned TEMPLATE_TAPS = 16;
  localparam int unsigned TAP_W = 8;
  localparam int unsigned SCORE_W = 28;
  localparam int unsigned PREROLL = TEMPLATE_TAPS - 1;
  localparam int unsigned SCAN_STEPS = BINS + PREROLL;
  localparam int unsigned SCAN_W = $clog2(SCAN_STEPS + 1);
  localparam int unsigned CENTRE_TAP = 8;

  // Bin reciprocal floor(2^57 / SLOT_PERIOD)
  localparam int unsigned BIN_RECIP_W = 27;

  // Epochs in 60.22 fixed point, pilot periods with 8 more integer bits
  localparam int unsigned FIXED_W = abq_pkg::TIME_W + abq_pkg::EPOCH_FRAC_W;
  localparam int unsigned SPAN_W = abq_pkg::PERIOD_W + 8;

  // Hypothesis offsets in sixteenths of a ppm
  localparam int unsigned STEP_W = 25;
  localparam int unsigned OFFSET_W = 11;
  localparam int unsigned SKEW_PRODUCT_W = OFFSET_W + STEP_W + 1;
  localparam int unsigned SPAN_MAX = 27;
  localparam int unsigned PPM_SHIFT = 4;
  localparam logic [2:0] FINE_PASS = 3'd7;
  localparam logic signed [OFFSET_W-1:0] STRIDE = OFFSET_W'(HYPOTHESES);
  localparam logic signed [OFFSET_W-1:0] FINE_LOW = OFFSET_W'(7);

  // Interpolated position in 1/256 bin
  localparam int unsigned SUB_W = 8;
  localparam int unsigned POS_W = BIN_W + SUB_W;
  localparam int unsigned DELTA_MAX = 1 << (SUB_W - 1);

  // Dwell in cycles, 384 per microsecond
  localparam int unsigned DWELL_W = 8 + 9;
  localparam int unsigned DRAIN_CYCLES = 8;

  typedef enum logic [4:0] {
    ACQ_IDLE,
    ACQ_CLEAR,
    ACQ_SETUP,
    ACQ_LOAD,
    ACQ_CATCHUP,
    ACQ_DWELL,
    ACQ_DRAIN,
    ACQ_SCAN,
    ACQ_SELECT,
    ACQ_TEST,
    ACQ_INTERP,
    ACQ_PLACE,
    ACQ_SCALE,
    ACQ_RATE,
    ACQ_PPB_SCALE,
    ACQ_PPB_RATE,
    ACQ_HANDOFF
  } acq_state_e;

endpackage
