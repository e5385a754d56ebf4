// Types and helpers shared by the stages of the sifting unit
package abq_sift_pkg;
  import abq_pkg::*;

  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_PORTS = 4;
  localparam int unsigned CANDIDATES = 7;
  localparam int unsigned INCREMENT_W = 2;

  // A record at the input stage
  typedef enum logic [1:0] {
    CLASS_NONE,
    CLASS_RAW,
    CLASS_KEPT,
    CLASS_DROPPED
  } record_class_e;

  typedef struct packed {
    record_class_e record_class;
    logic basis;
    logic bit_value;
    logic [SLOT_W-1:0] mapped_slot;
    logic [SLOT_W-1:0] slot;
    logic [SIFT_CHECK_W-1:0] check;
    logic [DECOY_CLASS_W-1:0] slot_class;
    record_t word;
  } lane_record_t;

  typedef logic [SIFT_COUNTERS-1:0][INCREMENT_W-1:0] increments_t;

  // Input stage register: the lanes, then what the cycle carries besides
  typedef struct packed {
    lane_record_t [LANES-1:0] lanes;
    logic frame_start;
    logic run_end;
    logic squash;
    logic reload;
    logic [SIFT_SEED_W-1:0] seed;
  } classified_t;

  // A closed group, with the class of its first record
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [SIFT_CHECK_W-1:0] check;
    logic [DECOY_CLASS_W-1:0] slot_class;
    logic multi;
    logic mixed;
    logic basis;
    logic bit_value;
  } sift_event_t;

  typedef enum logic [1:0] {
    TOKEN_NONE,
    TOKEN_EVENT,
    TOKEN_RAW
  } token_kind_e;

  // One lane of the group stage; a frame start's words ride in the two lanes.
  // A dropped multi-click makes no token but leaves its group in event_data.
  typedef struct packed {
    token_kind_e kind;
    logic dropped;
    sift_event_t event_data;
    logic [DECOY_CLASS_W-1:0] slot_class;
    record_t word;
  } token_t;

  typedef struct packed {
    token_t [LANES-1:0] tokens;
    logic frame_start;
    logic flush;
    logic run_end;
    logic reload;
    logic [SIFT_SEED_W-1:0] seed;
    logic [SIFT_COUNTERS-1:0][INCREMENT_W-1:0] closed;
  } grouped_t;

  // Fields of a sifted word, and the open word
  typedef struct packed {
    logic [SIFT_COUNT_W-1:0] last_index;
    logic [SIFT_CHECK_W-1:0] check;
    logic [SLOT_W-1:0] first_slot;
    logic [SIFT_EVENTS-2:0][SIFT_DELTA_W-1:0] delta;
    logic [SIFT_EVENTS-1:0][SIFT_EVENT_W-1:0] events;
  } word_fields_t;

  typedef struct packed {
    logic open;
    logic [SLOT_W-1:0] last_slot;
    word_fields_t fields;
  } word_state_t;

  // A word for the output queue; run_last marks the last word of a run
  typedef struct packed {
    logic frame_first;
    logic run_last;
    logic [DECOY_CLASS_W-1:0] slot_class;
    record_t word;
  } queue_entry_t;

  // A closed group for the decoy tap, coded as the tap's kinds
  localparam logic [1:0] TAP_CODE_EVENT = 2'd0;
  localparam logic [1:0] TAP_CODE_SQUASHED = 2'd1;
  localparam logic [1:0] TAP_CODE_DROPPED = 2'd2;

  typedef struct packed {
    logic valid;
    logic [1:0] kind;
    logic [DECOY_CLASS_W-1:0] slot_class;
    logic basis;
  } tap_group_t;

  function automatic logic [SIFT_SEED_W-1:0] xorshift(input logic [SIFT_SEED_W-1:0] x);
    logic [SIFT_SEED_W-1:0] y;
    y = x ^ (x << 13);
    y = y ^ (y >> 17);
    y = y ^ (y << 5);
    return y;
  endfunction

  function automatic logic in_window(input logic [PHASE_W-1:0] phase, input sift_window_t window);
    return phase >= window.start && {1'b0, phase} < window.stop;
  endfunction

  function automatic record_t sifted_word(input word_fields_t state);
    record_t word;
    word = '0;
    word[REC_INPUT_LSB+:INPUT_W] = REC_CODE_SIFT;
    word[SIFT_WORD_COUNT_LSB+:SIFT_COUNT_W] = state.last_index;
    word[SIFT_WORD_CHECK_LSB+:SIFT_CHECK_W] = state.check;
    word[SIFT_WORD_SLOT_LSB+:SLOT_W] = state.first_slot;
    for (int n = 1; n < SIFT_EVENTS; n++) begin
      word[SIFT_WORD_DELTA1_LSB-(n-1)*SIFT_DELTA_W+:SIFT_DELTA_W] = state.delta[n-1];
    end
    for (int n = 0; n < SIFT_EVENTS; n++) begin
      word[SIFT_WORD_EVENT0_LSB-n*SIFT_EVENT_W+:SIFT_EVENT_W] = state.events[n];
    end
    return word;
  endfunction

endpackage
