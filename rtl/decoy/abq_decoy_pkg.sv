// Types shared by the stages of the decoy counters
package abq_decoy_pkg;
  import abq_pkg::*;

  // Counts of a frame before its groups are in: DETECT0..3 and UNCOVERED
  localparam int unsigned RECORD_COUNTS = DECOY_CLASSES + 1;
  localparam int unsigned RECORD_UNCOVERED = DECOY_CLASSES;

  // Counts taken from the sifting tap: EVENT of basis 0 and 1, then MULTI
  localparam int unsigned EVENT_COUNTS = DECOY_COUNTERS - RECORD_COUNTS;

  // Frame sync never judges a tracking window longer than this
  localparam int unsigned TRACK_FRAMES_MAX = 255;
  localparam int unsigned TRACK_FRAMES_W = 8;

  localparam int unsigned WINDOW_FRAMES_W = DECOY_FRAMES_W + 1;

  // Codes of the tap's kinds
  localparam logic [1:0] TAP_CODE_EVENT = 2'd0;
  localparam logic [1:0] TAP_CODE_SQUASHED = 2'd1;
  localparam logic [1:0] TAP_CODE_DROPPED = 2'd2;

  // What a frame start or the end of a run hands to the judge
  typedef enum logic [1:0] {
    ENTRY_NONE  = 2'd0,
    ENTRY_FRAME = 2'd1,
    ENTRY_END   = 2'd2
  } entry_kind_e;

  // Result order of a record count
  function automatic int unsigned record_index(input int unsigned index);
    return index == RECORD_UNCOVERED ? DECOY_CNT_UNCOVERED : DECOY_CNT_DETECT0 + index;
  endfunction

  // Result order of a tap count: EVENT of basis 0, of basis 1, then MULTI,
  // each by class
  function automatic int unsigned event_index(input int unsigned index);
    if (index < DECOY_CLASSES) begin
      return DECOY_CNT_EVENT_B0_0 + index;
    end else if (index < 2 * DECOY_CLASSES) begin
      return DECOY_CNT_EVENT_B1_0 + index - DECOY_CLASSES;
    end
    return DECOY_CNT_MULTI0 + index - 2 * DECOY_CLASSES;
  endfunction

endpackage
