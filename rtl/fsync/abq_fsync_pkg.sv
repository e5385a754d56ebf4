// Sizes shared by the frame sync's submodules
package abq_fsync_pkg;
  import abq_pkg::*;

  // Histogram: 4,096 words of 16 bins, word w in bank w[3:0] at row w[11:4]
  localparam int unsigned BIN_W = 16;
  localparam int unsigned BINS = 16;
  localparam int unsigned BIN_SEL_W = 4;
  localparam int unsigned HWORD_W = BINS * BIN_W;
  localparam int unsigned HWORD_ADDR_W = 12;
  localparam int unsigned BANKS = 16;
  localparam int unsigned BANK_SEL_W = 4;
  localparam int unsigned BANK_DEPTH = 256;
  localparam int unsigned BANK_ADDR_W = 8;

  // Correlator
  localparam int unsigned CORR_LANES = 16;
  localparam int unsigned WINDOW_BITS = 2 * BINS;
  localparam int unsigned MARKER_CHUNKS = MARKER_MAX / BINS;
  localparam int unsigned CHUNK_SEL_W = $clog2(MARKER_CHUNKS);
  localparam int unsigned STEP_W = 7;
  localparam int unsigned SCORE_W = 28;
  localparam int unsigned TREE_W = BIN_W + 6;

  // Tracking sums
  localparam int unsigned TRACK_W = 32;

  typedef logic [BINS-1:0][BIN_W-1:0] hword_t;
  typedef logic signed [SCORE_W-1:0] score_t;

  // One coalesced update: a word and the increments of its bins
  typedef struct packed {
    logic [HWORD_ADDR_W-1:0] addr;
    hword_t inc;
  } hist_update_t;

  function automatic logic [BIN_W-1:0] sat_add(input logic [BIN_W-1:0] a,
                                               input logic [BIN_W-1:0] b);
    logic [BIN_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[BIN_W] ? {BIN_W{1'b1}} : sum[BIN_W-1:0];
  endfunction

endpackage
