// Types shared by the slot map's submodules
package abq_slot_pkg;
  import abq_pkg::*;

  // Stream positions: epoch serial number and slot within the pilot period
  localparam int unsigned SERIAL_W = 12;
  localparam int unsigned SLOT_IN_PILOT_W = 8;
  localparam int unsigned POS_W = SERIAL_W + SLOT_IN_PILOT_W;
  localparam int unsigned LEN_W = SLOT_W + 1;
  localparam int unsigned QUEUE_DEPTH = 8;

  typedef logic [POS_W-1:0] pos_t;
  typedef logic [LEN_W-1:0] len_t;

  // Detection fields that ride along with the mapping
  typedef struct packed {
    input_id_t input_id;
    logic [CODE_W-1:0] code;
    logic [GAP_W-1:0] gap;
  } det_tag_t;

  // Servo state copied into frame-start records
  typedef struct packed {
    servo_state_e state;
    logic signed [DCO_W-1:0] dco_word;
    logic signed [PHASE_ERR_W-1:0] phase_error;
    logic pilot_b;
  } servo_info_t;

  // An epoch held by the slot map
  typedef struct packed {
    time_t epoch;
    logic [RECIP_W-1:0] recip;
    logic [SERIAL_W-1:0] serial;
    logic [PILOT_INDEX_W-1:0] pilot_index;
    servo_info_t info;
  } held_epoch_t;

  // What the mapping stage needs of the two held epochs
  typedef struct packed {
    logic new_valid;
    logic old_valid;
    logic [RECIP_W-1:0] new_recip;
    logic [RECIP_W-1:0] old_recip;
    logic [SERIAL_W-1:0] new_serial;
    logic [SERIAL_W-1:0] old_serial;
    servo_state_e new_state;
    servo_state_e old_state;
  } epoch_pair_t;

  // Epoch 0 of the running series, while it is the only epoch held
  typedef struct packed {
    logic valid;
    time_t epoch;
    servo_state_e state;
  } first_epoch_t;

  // One mapped detection
  typedef struct packed {
    logic valid;
    pos_t pos;
    logic [PHASE_W-1:0] phase;
    logic covered;
    logic unlocked;
    det_tag_t tag;
  } mapped_t;

  // One stream cycle after mapping
  typedef struct packed {
    mapped_t [LANES-1:0] rec;
    servo_info_t info;
    logic rebase;
  } entry_t;

  // Working copy of the shadowed configuration
  typedef struct packed {
    logic [PILOT_INDEX_W-1:0] len_pilots_m1;
    logic [MARKER_LEN_W-1:0] marker_len;
    logic [PHASE_W-1:0] gate_start;
    logic [PHASE_W-1:0] gate_end;
    logic [GAP_W-1:0] ap_window;
    sift_cfg_t sift;
    decoy_cfg_t decoy;
  } frame_cfg_t;

  // A detection placed in its frame
  typedef struct packed {
    logic valid;
    logic [PHASE_W-1:0] phase;
    logic covered;
    logic unlocked;
    det_tag_t tag;
    logic [SLOT_W-1:0] slot;
    pos_t pos;
  } placed_t;

  // One output cycle of the frame stage: detections or a frame start, and
  // the marks of the commit and of an epoch restart
  typedef struct packed {
    placed_t [LANES-1:0] rec;
    logic frame_start;
    logic restart;
    logic reconfig;
    logic realign;
    servo_info_t info;
    logic [FRAME_W-1:0] frame;
    frame_cfg_t cfg;
  } placed_cycle_t;

  function automatic len_t frame_len(input logic [PILOT_INDEX_W-1:0] len_pilots_m1);
    logic [PILOT_INDEX_W:0] pilots;
    pilots = {1'b0, len_pilots_m1} + 1'b1;
    return {pilots, {SLOT_IN_PILOT_W{1'b0}}};
  endfunction

  function automatic logic servo_is_locked(input servo_state_e state);
    return state == SERVO_OPEN_LOOP || state == SERVO_LOCKED;
  endfunction

endpackage
