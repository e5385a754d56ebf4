// Record DMA burst descriptors and shared constants
package abq_dma_pkg;
  import abq_pkg::*;

  // Ring geometry in 8-byte words. The block size is the default of the DMA's parameter, and
  // burst fields are sized for it, so a smaller block fits them too.
  localparam int unsigned WORD_BYTES = REC_W / 8;
  localparam int unsigned RING_BLOCK_BYTES = 256;

  // Field widths
  localparam int unsigned BURST_WORDS_W = $clog2(RING_BLOCK_BYTES / WORD_BYTES + 1);
  localparam int unsigned BURST_BEATS_W = $clog2(BURST_BEATS + 1);
  localparam int unsigned MARKER_DEPTH = 4;
  localparam int unsigned MARKER_COUNT_W = $clog2(MARKER_DEPTH + 1);
  localparam int unsigned STAMP_W = 32;
  localparam int unsigned AGE_W = 25;
  localparam int unsigned TIMEOUT_W = 24;
  localparam int unsigned IRQ_COUNT_W = 16;
  localparam int unsigned DROP_W = 32;
  localparam int unsigned REASON_W = 3;
  localparam int unsigned W_FIFO_DEPTH = 4;

  localparam logic [2:0] AXI_SIZE_16 = 3'd4;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE_MODIFIABLE = 4'b0011;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;

  // One burst of one block, as formed by admission
  typedef struct packed {
    logic [BURST_WORDS_W-1:0] words;
    logic [BURST_BEATS_W-1:0] beats;
    logic low_skip;
    logic high_skip;
    logic split_end;
    logic [BURST_WORDS_W-1:0] records;
    logic [MARKER_COUNT_W-1:0] markers;
    logic [STAMP_W-1:0] stamp;
  } burst_t;

  // One AW, in AW order, until its B returns
  typedef struct packed {
    logic   writeback;
    burst_t burst;
  } issued_t;

  typedef struct packed {
    logic [REASON_W-1:0] reasons;
    logic [DROP_W-1:0]   count;
  } marker_t;

  // Source of one half of a buffer beat
  typedef enum logic [2:0] {
    HALF_NONE,
    HALF_HOLD,
    HALF_WORD0,
    HALF_WORD1,
    HALF_WORD2
  } half_sel_e;

  function automatic logic [DROP_W-1:0] add_saturate(input logic [DROP_W-1:0] a,
                                                     input logic [DROP_W-1:0] b);
    logic [DROP_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[DROP_W] ? '1 : sum[DROP_W-1:0];
  endfunction

endpackage
