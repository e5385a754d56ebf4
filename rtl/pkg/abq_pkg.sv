// Shared widths, formats and register map of the photon-timing receiver
package abq_pkg;

  // Inputs
  localparam int unsigned NUM_INPUTS = 10;
  localparam int unsigned NUM_DATA_INPUTS = 8;
  localparam int unsigned PILOT_INPUT = 8;
  localparam int unsigned PILOT_B_INPUT = 9;
  localparam int unsigned NUM_PILOTS = 2;
  // CAL_CTRL.CH_MASK keeps nine bits; its top bit selects both pilots
  localparam int unsigned CH_MASK_W = 9;
  localparam int unsigned INPUT_W = 4;
  localparam int unsigned DATA_INPUT_W = $clog2(NUM_DATA_INPUTS);

  // Delay line and codes
  localparam int unsigned TAPS = 192;
  localparam int unsigned CODE_W = 8;
  localparam int unsigned TABLE_DEPTH = 192;
  localparam int unsigned TABLE_ADDR_W = 8;
  localparam int unsigned TABLE_W = 13;
  localparam int unsigned TABLE_MAX = 4096;
  localparam int unsigned HIST_W = 24;

  // Time: 48-bit coarse count and 12 fine bits of 1/4096 coarse period
  localparam int unsigned COARSE_W = 48;
  localparam int unsigned FINE_W = 12;
  localparam int unsigned TIME_W = COARSE_W + FINE_W;
  localparam int unsigned GAP_W = 16;
  localparam int unsigned DEAD_TIME_W = 8;
  localparam int unsigned DEAD_TIME_FLOOR = 2;
  localparam int unsigned SKEW_W = 14;
  localparam int signed SKEW_MIN = -(2 ** (SKEW_W - 1));

  // Record path
  localparam int unsigned LANES = 2;
  localparam int unsigned REC_W = 64;
  localparam int unsigned SLOT_W = 16;
  localparam int unsigned PHASE_W = 12;
  localparam int unsigned FRAME_W = 48;
  localparam int unsigned FRAME_LOW_W = 28;
  localparam int unsigned PILOT_INDEX_W = 8;
  localparam int unsigned MARKER_LEN_W = 11;
  localparam int unsigned MARKER_MAX = 1024;

  // Epochs: slot period in fine units, unsigned 10.22; reciprocal 2^63 / period
  localparam int unsigned PERIOD_W = 32;
  localparam int unsigned PERIOD_FRAC_W = 22;
  localparam int unsigned EPOCH_FRAC_W = 22;
  localparam int unsigned RECIP_W = 32;
  localparam int unsigned DT_W = 18;
  localparam int unsigned PRODUCT_W = DT_W + RECIP_W;
  localparam int unsigned PRODUCT_SLOT_LSB = 41;
  localparam int unsigned PRODUCT_PHASE_LSB = 29;
  localparam logic [PERIOD_W-1:0] PERIOD_NOMINAL = 32'h9D49_5183;
  localparam int unsigned DCO_W = 24;
  localparam int unsigned PHASE_ERR_W = 32;

  // Second pilot: standby detector and switch
  localparam int unsigned SWITCH_MISSES_W = 8;
  localparam int unsigned SWITCH_MISSES_FLOOR = 4;
  localparam int unsigned QUALIFY_N_W = 16;
  localparam int unsigned AVG_LOG2_W = 4;
  localparam int unsigned AVG_LOG2_MAX = 12;
  localparam int unsigned PILOT_OFFSET_W = 32;
  localparam int unsigned PILOT_OFFSET_FRAC_W = 8;

  // Buses
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned BURST_BEATS = 16;
  localparam int unsigned MAX_BURSTS = 16;
  localparam int unsigned DMA_BUFFER_BEATS = 512;

  // Gate generator
  localparam int unsigned GATES_PER_CYCLE = 2;
  localparam int unsigned GATE_LEAD = 8;
  localparam int unsigned GATE_LOOK = 4;
  localparam int unsigned GATE_EPOCH_DELAY = 16;
  localparam int unsigned GATE_HIT_LATENCY = 6;
  localparam int unsigned GATE_GAP_FLOOR = 2048;
  localparam int unsigned GATE_PITCH_W = 4;
  localparam int unsigned GATE_PITCH_MIN = 2;
  localparam int unsigned GATE_PITCH_MAX = 8;
  localparam int unsigned GATE_OFFSET_W = 8;
  localparam int unsigned GATE_DELAY_W = 18;
  localparam int unsigned GATE_WIDTH_W = 16;
  localparam int unsigned GATE_HOLDOFF_W = 16;
  localparam int unsigned GATE_GAP_W = 16;
  localparam int unsigned GATE_COUNT_W = 32;
  localparam int unsigned GATE_KINDS = 4;

  // Sifting
  localparam int unsigned SIFT_KIND_W = 2;
  localparam int unsigned SIFT_MAP_W = 4;
  localparam int unsigned SIFT_EVENTS = 4;
  localparam int unsigned SIFT_COUNT_W = 2;
  localparam int unsigned SIFT_CHECK_W = 6;
  localparam int unsigned SIFT_DELTA_W = 8;
  localparam int unsigned SIFT_EVENT_W = 3;
  localparam int unsigned SIFT_SEED_W = 32;
  localparam int unsigned SIFT_COUNTERS = 11;
  localparam int unsigned SIFT_COUNTER_W = 32;

  // Decoy-state counters
  localparam int unsigned DECOY_CLASSES = 4;
  localparam int unsigned DECOY_CLASS_W = $clog2(DECOY_CLASSES);
  localparam int unsigned DECOY_TABLE_DEPTH = 65536;
  localparam int unsigned DECOY_ENTRIES_PER_WORD = 16;
  localparam int unsigned DECOY_WORD_ADDR_W = $clog2(DECOY_TABLE_DEPTH / DECOY_ENTRIES_PER_WORD);
  localparam int unsigned DECOY_FRAMES_W = 16;
  localparam int unsigned DECOY_COUNTERS = 17;
  localparam int unsigned DECOY_COUNTER_W = 32;

  typedef logic [TIME_W-1:0] time_t;
  typedef logic [COARSE_W-1:0] coarse_t;
  typedef logic [INPUT_W-1:0] input_id_t;
  typedef logic [REC_W-1:0] record_t;

  // Front end to calibration, one per input
  typedef struct packed {
    logic [CODE_W-1:0] code;
    coarse_t coarse;
  } raw_event_t;

  // Calibration to merge, one per input
  typedef struct packed {
    time_t time_stamp;
    logic [CODE_W-1:0] code;
    logic [GAP_W-1:0] gap;
    logic bank;
  } timed_event_t;

  // Merge to slot map, one per lane
  typedef struct packed {
    input_id_t input_id;
    time_t time_stamp;
    logic [CODE_W-1:0] code;
    logic [GAP_W-1:0] gap;
  } lane_event_t;

  typedef enum logic [2:0] {
    SERVO_IDLE = 3'd0,
    SERVO_OPEN_LOOP = 3'd1,
    SERVO_ACQUIRE = 3'd2,
    SERVO_PULL_IN = 3'd3,
    SERVO_LOCKED = 3'd4,
    SERVO_HOLDOVER = 3'd5,
    SERVO_COAST = 3'd6
  } servo_state_e;

  // Servo to slot map, one per pilot period
  typedef struct packed {
    time_t epoch;
    logic [EPOCH_FRAC_W-1:0] epoch_frac;
    logic [PILOT_INDEX_W-1:0] pilot_index;
    logic [PERIOD_W-1:0] period;
    logic [RECIP_W-1:0] recip;
    servo_state_e state;
    logic locked;
    logic signed [PHASE_ERR_W-1:0] phase_error;
    logic signed [DCO_W-1:0] dco_word;
    logic pilot_b;
  } epoch_bundle_t;

  // Standby pilot detector
  typedef enum logic [1:0] {
    STANDBY_ABSENT = 2'd0,
    STANDBY_SEEDING = 2'd1,
    STANDBY_QUALIFIED = 2'd2
  } standby_state_e;

  // Record layout, fields from the top
  localparam int unsigned REC_INPUT_LSB = 60;
  localparam int unsigned REC_FLAGS_LSB = 56;
  localparam int unsigned REC_PHASE_LSB = 44;
  localparam int unsigned REC_SLOT_LSB = 28;
  localparam int unsigned REC_FRAME_LSB = 0;
  localparam int unsigned FLAG_IN_GATE = 3;
  localparam int unsigned FLAG_IN_MARKER = 2;
  localparam int unsigned FLAG_AFTERPULSE = 1;
  localparam int unsigned FLAG_UNLOCKED = 0;
  localparam logic [INPUT_W-1:0] REC_CODE_FRAME = 4'hF;
  localparam logic [INPUT_W-1:0] REC_CODE_DROP = 4'hE;
  localparam int unsigned FRAME_FLAG_SECOND = 3;
  localparam int unsigned FRAME_FLAG_REALIGN = 2;
  localparam int unsigned FRAME_FLAG_PILOT_B = 1;
  localparam int unsigned DROP_RING_FULL = 0;
  localparam int unsigned DROP_BUFFER_FULL = 1;
  localparam int unsigned DROP_BUS_ERROR = 2;

  typedef struct packed {
    logic in_gate;
    logic in_marker;
    logic afterpulse;
    logic unlocked;
  } record_flags_t;

  // Sifted word (code 13): count less one, frame check bits, slot in frame of
  // event 0, deltas of events 1 to 3, then events 0 to 3 as {multi, basis, bit}
  localparam logic [INPUT_W-1:0] REC_CODE_SIFT = 4'hD;
  localparam int unsigned SIFT_WORD_COUNT_LSB = 58;
  localparam int unsigned SIFT_WORD_CHECK_LSB = 52;
  localparam int unsigned SIFT_WORD_SLOT_LSB = 36;
  localparam int unsigned SIFT_WORD_DELTA1_LSB = 28;
  localparam int unsigned SIFT_WORD_EVENT0_LSB = 9;

  // SIFT_MAP nibble of one data input
  typedef enum logic [SIFT_KIND_W-1:0] {
    SIFT_RAW = 2'd0,
    SIFT_DROP = 2'd1,
    SIFT_FIXED = 2'd2,
    SIFT_TIME_BIN = 2'd3
  } sift_kind_e;

  typedef struct packed {
    logic fixed_bit;
    logic basis;
    sift_kind_e kind;
  } sift_input_t;

  // Phase window [start, stop) in 1/4096 slot, stop up to 4096; a window
  // with start >= stop is empty
  typedef struct packed {
    logic [PHASE_W:0] stop;
    logic [PHASE_W-1:0] start;
  } sift_window_t;

  // SIFT_CTRL.DROP, over the record flags
  typedef struct packed {
    logic out_of_gate;
    logic in_marker;
    logic afterpulse;
    logic unlocked;
  } sift_drop_t;

  // Sifting settings, committed with FRAME_CFG. The written seed_mark toggles
  // on every SIFT_SEED write, and the committed one once at each commit that
  // follows a write, so the sifting unit reloads once per committed seed
  typedef struct packed {
    logic enable;
    logic squash;
    sift_drop_t drop;
    sift_input_t [NUM_DATA_INPUTS-1:0] map;
    sift_window_t early;
    sift_window_t late;
    sift_window_t accept;
    logic [SIFT_SEED_W-1:0] seed;
    logic seed_mark;
  } sift_cfg_t;

  // Sifting settings at reset, as the SIFT_* registers reset
  localparam logic [PHASE_W:0] SIFT_HALF_SLOT = (PHASE_W + 1)'(1 << (PHASE_W - 1));
  localparam logic [PHASE_W:0] SIFT_WHOLE_SLOT = (PHASE_W + 1)'(1 << PHASE_W);
  localparam sift_cfg_t SIFT_CFG_RESET = '{
      enable: 1'b0,
      squash: 1'b0,
      drop: '{out_of_gate: 1'b0, in_marker: 1'b1, afterpulse: 1'b1, unlocked: 1'b1},
      map: '0,
      early: '{stop: SIFT_HALF_SLOT, start: '0},
      late: '{stop: SIFT_WHOLE_SLOT, start: PHASE_W'(SIFT_HALF_SLOT)},
      accept: '{stop: SIFT_WHOLE_SLOT, start: '0},
      seed: SIFT_SEED_W'(1),
      seed_mark: 1'b0
  };

  // Decoy settings, committed with FRAME_CFG
  typedef struct packed {
    logic enable;
    logic qualify;
    logic [DECOY_FRAMES_W-1:0] frames;
  } decoy_cfg_t;

  localparam decoy_cfg_t DECOY_CFG_RESET = '{enable: 1'b0, qualify: 1'b1, frames: DECOY_FRAMES_W'(1)};

  // Frame sync's verdict on a tracking window. It sits here rather than in
  // the verdict interface because the lint and coverage builds find no enum
  // item through an interface port.
  typedef enum logic [1:0] {
    VERDICT_GOOD = 2'd0,
    VERDICT_BAD = 2'd1,
    VERDICT_SLIP = 2'd2
  } fsync_verdict_e;

  // Counter order of the decoy counts: DETECT, EVENT of basis 0, EVENT of
  // basis 1 and MULTI, each by class, then UNCOVERED
  localparam int unsigned DECOY_CNT_DETECT0 = 0;
  localparam int unsigned DECOY_CNT_EVENT_B0_0 = 4;
  localparam int unsigned DECOY_CNT_EVENT_B1_0 = 8;
  localparam int unsigned DECOY_CNT_MULTI0 = 12;
  localparam int unsigned DECOY_CNT_UNCOVERED = 16;

  // Counter order of the sift counts
  localparam int unsigned SIFT_CNT_EVENTS0 = 0;
  localparam int unsigned SIFT_CNT_SQUASHED = 4;
  localparam int unsigned SIFT_CNT_MULTI_DROP = 5;
  localparam int unsigned SIFT_CNT_FLAG_DROP = 6;
  localparam int unsigned SIFT_CNT_UNCOVERED = 7;
  localparam int unsigned SIFT_CNT_INCONCLUSIVE = 8;
  localparam int unsigned SIFT_CNT_MODE_DROP = 9;
  localparam int unsigned SIFT_CNT_WORDS = 10;

  function automatic record_t pack_detection(
      input input_id_t input_id, input record_flags_t flags, input logic [PHASE_W-1:0] phase,
      input logic [SLOT_W-1:0] slot, input logic [FRAME_W-1:0] frame);
    record_t word;
    word = '0;
    word[REC_INPUT_LSB+:INPUT_W] = input_id;
    word[REC_FLAGS_LSB+FLAG_IN_GATE] = flags.in_gate;
    word[REC_FLAGS_LSB+FLAG_IN_MARKER] = flags.in_marker;
    word[REC_FLAGS_LSB+FLAG_AFTERPULSE] = flags.afterpulse;
    word[REC_FLAGS_LSB+FLAG_UNLOCKED] = flags.unlocked;
    word[REC_PHASE_LSB+:PHASE_W] = phase;
    word[REC_SLOT_LSB+:SLOT_W] = slot;
    word[REC_FRAME_LSB+:FRAME_LOW_W] = frame[FRAME_LOW_W-1:0];
    return word;
  endfunction

  function automatic record_t pack_frame_first(input logic realign, input logic unlocked,
                                               input logic [FRAME_W-1:0] frame);
    record_t word;
    word = '0;
    word[REC_INPUT_LSB+:INPUT_W] = REC_CODE_FRAME;
    word[REC_FLAGS_LSB+FRAME_FLAG_REALIGN] = realign;
    word[REC_FLAGS_LSB+FLAG_UNLOCKED] = unlocked;
    word[FRAME_W-1:0] = frame;
    return word;
  endfunction

  function automatic record_t pack_frame_second(input servo_state_e state,
                                                input logic signed [DCO_W-1:0] dco_word,
                                                input logic signed [PHASE_ERR_W-1:0] phase_error);
    return {REC_CODE_FRAME, 1'b1, state, dco_word, phase_error};
  endfunction

  function automatic record_t pack_drop(input logic [2:0] reasons, input logic [31:0] lost);
    return {REC_CODE_DROP, 1'b0, reasons, 24'd0, lost};
  endfunction

  function automatic logic is_frame_first(input record_t word);
    return word[REC_INPUT_LSB+:INPUT_W] == REC_CODE_FRAME && !word[REC_FLAGS_LSB+FRAME_FLAG_SECOND];
  endfunction

  // Modular time order
  function automatic time_t time_diff(input time_t a, input time_t b);
    return a - b;
  endfunction

  function automatic logic time_before(input time_t a, input time_t b);
    time_t diff;
    diff = a - b;
    return diff[TIME_W-1];
  endfunction

  // Register map, byte addresses
  localparam logic [APB_ADDR_W-1:0] REG_ID = 16'h0000;
  localparam logic [APB_ADDR_W-1:0] REG_VERSION = 16'h0004;
  localparam logic [APB_ADDR_W-1:0] REG_RUN = 16'h0008;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 16'h000C;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_CAUSE = 16'h0010;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_MASK = 16'h0014;
  localparam logic [APB_ADDR_W-1:0] REG_CH_EN = 16'h0018;
  localparam logic [APB_ADDR_W-1:0] REG_DEAD_TIME = 16'h001C;
  localparam logic [APB_ADDR_W-1:0] REG_PRELOAD_LO = 16'h0020;
  localparam logic [APB_ADDR_W-1:0] REG_PRELOAD_HI = 16'h0024;
  localparam logic [APB_ADDR_W-1:0] REG_TB_CTRL = 16'h0028;
  localparam logic [APB_ADDR_W-1:0] REG_COUNT_LO = 16'h002C;
  localparam logic [APB_ADDR_W-1:0] REG_COUNT_HI = 16'h0030;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_CTRL = 16'h0034;
  localparam logic [APB_ADDR_W-1:0] REG_CH_STAT = 16'h0038;
  localparam logic [APB_ADDR_W-1:0] REG_SKEW0 = 16'h0040;
  localparam logic [APB_ADDR_W-1:0] REG_OVF_COUNT0 = 16'h0080;
  localparam logic [APB_ADDR_W-1:0] REG_DT_DROP0 = 16'h00C0;

  localparam logic [APB_ADDR_W-1:0] REG_CAL_CTRL = 16'h0100;
  localparam logic [APB_ADDR_W-1:0] REG_CAL_STAT = 16'h0104;
  localparam logic [APB_ADDR_W-1:0] REG_SPAN_TAPS0 = 16'h0108;
  localparam logic [APB_ADDR_W-1:0] REG_TBL_ADDR = 16'h0130;
  localparam logic [APB_ADDR_W-1:0] REG_TBL_DATA = 16'h0134;

  localparam logic [APB_ADDR_W-1:0] REG_PILOT_CFG = 16'h0200;
  localparam logic [APB_ADDR_W-1:0] REG_ACQ_CTRL = 16'h0204;
  localparam logic [APB_ADDR_W-1:0] REG_ACQ_STAT = 16'h0208;
  localparam logic [APB_ADDR_W-1:0] REG_ACQ_TEST = 16'h020C;
  localparam logic [APB_ADDR_W-1:0] REG_TEMPLATE0 = 16'h0210;
  localparam logic [APB_ADDR_W-1:0] REG_ACQ_FREQ = 16'h0220;
  localparam logic [APB_ADDR_W-1:0] REG_ACQ_PHASE = 16'h0224;

  localparam logic [APB_ADDR_W-1:0] REG_SERVO_CFG = 16'h0300;
  localparam logic [APB_ADDR_W-1:0] REG_SERVO_CTRL = 16'h0304;
  localparam logic [APB_ADDR_W-1:0] REG_SLOT_PERIOD = 16'h0308;
  localparam logic [APB_ADDR_W-1:0] REG_LOCK_CFG = 16'h030C;
  localparam logic [APB_ADDR_W-1:0] REG_LOCK_STAT = 16'h0310;
  localparam logic [APB_ADDR_W-1:0] REG_LOCK_FREQ = 16'h0314;
  localparam logic [APB_ADDR_W-1:0] REG_LOCK_PHASE = 16'h0318;
  localparam logic [APB_ADDR_W-1:0] REG_DCO_WORD = 16'h031C;
  localparam logic [APB_ADDR_W-1:0] REG_PILOT_MISS = 16'h0320;
  localparam logic [APB_ADDR_W-1:0] REG_PILOT_OUTLIER = 16'h0324;
  localparam logic [APB_ADDR_W-1:0] REG_LOCK_LOSS = 16'h0328;
  localparam logic [APB_ADDR_W-1:0] REG_PHOTON_CFG = 16'h032C;
  localparam logic [APB_ADDR_W-1:0] REG_EPOCH_COUNT = 16'h0330;
  localparam logic [APB_ADDR_W-1:0] REG_PILOT_SEL = 16'h0334;
  localparam logic [APB_ADDR_W-1:0] REG_PILOT_SWITCH_CFG = 16'h0338;
  localparam logic [APB_ADDR_W-1:0] REG_PILOT_STAT = 16'h033C;
  localparam logic [APB_ADDR_W-1:0] REG_SWITCH_COUNT = 16'h0340;
  localparam logic [APB_ADDR_W-1:0] REG_STANDBY_MISS = 16'h0344;
  localparam logic [APB_ADDR_W-1:0] REG_PILOT_OFFSET_A = 16'h0348;
  localparam logic [APB_ADDR_W-1:0] REG_PILOT_OFFSET_B = 16'h034C;

  localparam logic [APB_ADDR_W-1:0] REG_FRAME_CFG = 16'h0400;
  localparam logic [APB_ADDR_W-1:0] REG_GATE_CFG = 16'h0404;
  localparam logic [APB_ADDR_W-1:0] REG_AP_WINDOW = 16'h0408;
  localparam logic [APB_ADDR_W-1:0] REG_FRAME_OFFSET = 16'h040C;
  localparam logic [APB_ADDR_W-1:0] REG_FRAME_NUM_LO = 16'h0410;
  localparam logic [APB_ADDR_W-1:0] REG_FRAME_NUM_HI = 16'h0414;
  localparam logic [APB_ADDR_W-1:0] REG_OFFSET_ARM = 16'h0418;
  localparam logic [APB_ADDR_W-1:0] REG_SLOT_STAT = 16'h041C;

  localparam logic [APB_ADDR_W-1:0] REG_FS_CTRL = 16'h0500;
  localparam logic [APB_ADDR_W-1:0] REG_FS_STAT = 16'h0504;
  localparam logic [APB_ADDR_W-1:0] REG_FS_TEST = 16'h0508;
  localparam logic [APB_ADDR_W-1:0] REG_FS_TRACK = 16'h050C;
  localparam logic [APB_ADDR_W-1:0] REG_FS_PEAK = 16'h0510;
  localparam logic [APB_ADDR_W-1:0] REG_FS_HIST_DROP = 16'h0514;
  localparam logic [APB_ADDR_W-1:0] REG_MARKER0 = 16'h0580;

  localparam logic [APB_ADDR_W-1:0] REG_STATS_CTRL = 16'h0600;
  localparam logic [APB_ADDR_W-1:0] REG_STATS_COUNT0 = 16'h0640;
  localparam logic [APB_ADDR_W-1:0] REG_STATS_GATED0 = 16'h0680;
  localparam logic [APB_ADDR_W-1:0] REG_STATS_SLIPS = 16'h06C0;
  localparam logic [APB_ADDR_W-1:0] REG_STATS_LOCK_LOSS = 16'h06C4;
  localparam logic [APB_ADDR_W-1:0] REG_RESID_ADDR = 16'h06C8;
  localparam logic [APB_ADDR_W-1:0] REG_RESID_DATA = 16'h06CC;
  localparam logic [APB_ADDR_W-1:0] REG_STATS_HIST_DROP = 16'h06D0;
  localparam logic [APB_ADDR_W-1:0] REG_STATS_PILOT0 = 16'h06D4;

  localparam logic [APB_ADDR_W-1:0] REG_RING_BASE_LO = 16'h0700;
  localparam logic [APB_ADDR_W-1:0] REG_RING_BASE_HI = 16'h0704;
  localparam logic [APB_ADDR_W-1:0] REG_RING_SIZE = 16'h0708;
  localparam logic [APB_ADDR_W-1:0] REG_RING_RD = 16'h070C;
  localparam logic [APB_ADDR_W-1:0] REG_RING_WR = 16'h0710;
  localparam logic [APB_ADDR_W-1:0] REG_WB_ADDR_LO = 16'h0714;
  localparam logic [APB_ADDR_W-1:0] REG_WB_ADDR_HI = 16'h0718;
  localparam logic [APB_ADDR_W-1:0] REG_DMA_CTRL = 16'h071C;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_COUNT = 16'h0720;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_TIMEOUT = 16'h0724;
  localparam logic [APB_ADDR_W-1:0] REG_DMA_ERR = 16'h0728;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_ADDR_LO = 16'h072C;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_ADDR_HI = 16'h0730;
  localparam logic [APB_ADDR_W-1:0] REG_DROP_RING = 16'h0734;
  localparam logic [APB_ADDR_W-1:0] REG_DROP_BUFFER = 16'h0738;
  localparam logic [APB_ADDR_W-1:0] REG_DROP_BUS = 16'h073C;
  localparam logic [APB_ADDR_W-1:0] REG_DMA_STAT = 16'h0740;

  localparam logic [APB_ADDR_W-1:0] REG_GATE_CTRL = 16'h0800;
  localparam logic [APB_ADDR_W-1:0] REG_GATE_STAT = 16'h0804;
  localparam logic [APB_ADDR_W-1:0] REG_GATE_HOLDOFF = 16'h0808;
  localparam logic [APB_ADDR_W-1:0] REG_GATE_MIN_GAP = 16'h080C;
  localparam logic [APB_ADDR_W-1:0] REG_GATE_DELAY0 = 16'h0820;
  localparam logic [APB_ADDR_W-1:0] REG_GATE_WIDTH0 = 16'h0840;
  localparam logic [APB_ADDR_W-1:0] REG_GATE_GATES0 = 16'h0860;
  localparam logic [APB_ADDR_W-1:0] REG_GATE_HELD0 = 16'h0880;
  localparam logic [APB_ADDR_W-1:0] REG_GATE_LATE0 = 16'h08A0;
  localparam logic [APB_ADDR_W-1:0] REG_GATE_SKIPPED0 = 16'h08C0;

  localparam logic [APB_ADDR_W-1:0] REG_SIFT_CTRL = 16'h0900;
  localparam logic [APB_ADDR_W-1:0] REG_SIFT_MAP = 16'h0904;
  localparam logic [APB_ADDR_W-1:0] REG_SIFT_EARLY = 16'h0908;
  localparam logic [APB_ADDR_W-1:0] REG_SIFT_LATE = 16'h090C;
  localparam logic [APB_ADDR_W-1:0] REG_SIFT_ACCEPT = 16'h0910;
  localparam logic [APB_ADDR_W-1:0] REG_SIFT_SEED = 16'h0914;
  localparam logic [APB_ADDR_W-1:0] REG_SIFT_STAT = 16'h0918;
  localparam logic [APB_ADDR_W-1:0] REG_SIFT_COUNT0 = 16'h0940;

  localparam logic [APB_ADDR_W-1:0] REG_DECOY_CTRL = 16'h0A00;
  localparam logic [APB_ADDR_W-1:0] REG_DECOY_CFG = 16'h0A04;
  localparam logic [APB_ADDR_W-1:0] REG_DECOY_STAT = 16'h0A08;
  localparam logic [APB_ADDR_W-1:0] REG_DECOY_RELEASE = 16'h0A0C;
  localparam logic [APB_ADDR_W-1:0] REG_DECOY_TBL_ADDR = 16'h0A10;
  localparam logic [APB_ADDR_W-1:0] REG_DECOY_TBL_DATA = 16'h0A14;
  localparam logic [APB_ADDR_W-1:0] REG_DECOY_FRAMES = 16'h0A18;
  localparam logic [APB_ADDR_W-1:0] REG_DECOY_FIRST_LO = 16'h0A1C;
  localparam logic [APB_ADDR_W-1:0] REG_DECOY_FIRST_HI = 16'h0A20;
  localparam logic [APB_ADDR_W-1:0] REG_DECOY_OVERRUN = 16'h0A24;
  localparam logic [APB_ADDR_W-1:0] REG_DECOY_COUNT0 = 16'h0A40;

  localparam logic [31:0] ID_VALUE = 32'h4142_514B;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

  // Interrupt causes
  localparam int unsigned IRQ_W = 20;
  localparam int unsigned IRQ_RING = 0;
  localparam int unsigned IRQ_DMA_ERROR = 1;
  localparam int unsigned IRQ_RING_DROP = 2;
  localparam int unsigned IRQ_BUFFER_DROP = 3;
  localparam int unsigned IRQ_MERGE_OVERFLOW = 4;
  localparam int unsigned IRQ_PRELOAD_REFUSED = 5;
  localparam int unsigned IRQ_CAL_DONE = 6;
  localparam int unsigned IRQ_ACQ_DONE = 7;
  localparam int unsigned IRQ_ACQ_FAIL = 8;
  localparam int unsigned IRQ_LOCK_GAINED = 9;
  localparam int unsigned IRQ_LOCK_LOST = 10;
  localparam int unsigned IRQ_FRAME_LOCK = 11;
  localparam int unsigned IRQ_FRAME_MISS = 12;
  localparam int unsigned IRQ_SLIP = 13;
  localparam int unsigned IRQ_SNAPSHOT = 14;
  localparam int unsigned IRQ_HIST_DROP = 15;
  localparam int unsigned IRQ_GATE_LATE = 16;
  localparam int unsigned IRQ_DECOY_DONE = 17;
  localparam int unsigned IRQ_DECOY_OVERRUN = 18;
  localparam int unsigned IRQ_PILOT_SWITCH = 19;

endpackage
