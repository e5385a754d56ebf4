// Unit testbench of the servo's epoch generator and the slot map. The bench
// stands in for the merge: it emits a sorted stream on the two lanes with
// its own watermark and honours the merge hold. A reference model built
// from the rules (absolute slot positions, integer-division reciprocal)
// predicts every record word, background sample, residual and epoch.
// +pilot_b_pm=N adds pilot B events, which make no record.
module tb_abq_slot;
  import abq_pkg::*;
  import slot_tb_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned TICK_U = 1 << FINE_W;
  localparam int unsigned SETTLE = 40;
  localparam int unsigned RECIP_WAIT = 80;
  localparam int unsigned REPORT_LIMIT = 20;
  localparam int unsigned DCO_SHIFT_DEFAULT = 8;
  localparam int unsigned HISTORY = 64;
  // An epoch seen published at cycle m is held for lane cycles m - 4 on, a
  // first pilot emitted at cycle n is published at n + 3, and a watermark
  // emitted at n is compared in time for a publish seen at n + 5. A
  // detection at exactly epoch 0 that saw no epoch still gets it when
  // epoch 0 is seen published by its lane cycle + 8.
  localparam int unsigned HOLD_LAG = 4;
  localparam int unsigned TIE_LAG = 8;
  localparam int unsigned TIE_WINDOW = 5;
  localparam int unsigned PILOT_LAG = 3;
  localparam int unsigned WATERMARK_LAG = 5;
  localparam int unsigned PUBLISH_SPACING = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1302ps clk = !clk;

  abq_lane_if lanes ();
  abq_epoch_if epoch ();
  abq_servo_ctl_if servo_ctl ();
  abq_slot_ctl_if slot_ctl ();
  abq_offset_if offset ();
  abq_record_if rec ();
  abq_bg_sample_if bg ();
  abq_residual_if resid ();
  abq_acq_handoff_if handoff ();

  assign handoff.valid = 1'b0;
  assign handoff.epoch = '0;
  assign handoff.epoch_frac = '0;
  assign handoff.period = '0;
  assign handoff.pilot_b = 1'b0;

  logic signed [DCO_W-1:0] dco_word;
  logic dco_strobe;

  abq_servo u_servo (
      .clk       (clk),
      .rst_n     (rst_n),
      .lanes     (lanes),
      .ctl       (servo_ctl),
      .epoch     (epoch),
      .resid     (resid),
      .handoff   (handoff),
      .dco_word  (dco_word),
      .dco_strobe(dco_strobe)
  );

  abq_slot_map u_slot_map (
      .clk   (clk),
      .rst_n (rst_n),
      .lanes (lanes),
      .epoch (epoch),
      .ctl   (slot_ctl),
      .offset(offset),
      .rec   (rec),
      .bg    (bg),
      .resid (resid)
  );

  // ---------------------------------------------------------------------
  // Register values the bench drives

  int unsigned len_m1_reg;
  int unsigned marker_reg;
  int unsigned gate_start_reg;
  int unsigned gate_end_reg;
  int unsigned ap_reg;
  logic run_reg;
  longint unsigned period_reg;
  int unsigned dco_shift_reg;
  sift_cfg_t sift_reg;
  decoy_cfg_t decoy_reg;
  logic config_write_reg;
  logic decoy_write_reg;

  always_comb begin
    slot_ctl.run = run_reg;
    slot_ctl.len_pilots_m1 = PILOT_INDEX_W'(len_m1_reg);
    slot_ctl.marker_len = MARKER_LEN_W'(marker_reg);
    slot_ctl.gate_start = PHASE_W'(gate_start_reg);
    slot_ctl.gate_end = PHASE_W'(gate_end_reg);
    slot_ctl.ap_window = GAP_W'(ap_reg);
    slot_ctl.sift = sift_reg;
    slot_ctl.config_write = config_write_reg;
    slot_ctl.decoy = decoy_reg;
    slot_ctl.decoy_write = decoy_write_reg;
    servo_ctl.period = PERIOD_W'(period_reg);
    servo_ctl.dco_shift = 5'(dco_shift_reg);
    servo_ctl.span_ppm = 8'd25;
    servo_ctl.dwell_us = 8'd100;
    servo_ctl.acq_start = 1'b0;
    servo_ctl.acq_abort = 1'b0;
    servo_ctl.acq_ratio = 8'h30;
    servo_ctl.acq_min_peak = 16'd16;
    servo_ctl.acq_template = '0;
    servo_ctl.bw_hz = 16'd1000;
    servo_ctl.holdover_pilots = 16'd4096;
    servo_ctl.closed_loop = 1'b0;
    servo_ctl.lock_n = 8'd64;
    servo_ctl.settle_limit = 8'd12;
    servo_ctl.lock_win = 16'd79;
    servo_ctl.photon_count = 16'd1024;
    servo_ctl.photon_shift = 8'd10;
    servo_ctl.pilot_select = 1'b0;
    servo_ctl.protect = 1'b0;
    servo_ctl.auto_switch = 1'b1;
    servo_ctl.switch_request = 1'b0;
    servo_ctl.switch_misses = 8'd4;
    servo_ctl.qualify_n = 16'd256;
    servo_ctl.avg_log2 = 4'd8;
  end

  initial begin
    slot_ctl.offset_arm = 1'b0;
    slot_ctl.offset = '0;
    offset.arm = 1'b0;
    offset.offset = '0;
    servo_ctl.restart = 1'b0;
  end

  // ---------------------------------------------------------------------
  // Test state

  string test_name;
  int unsigned errors = 0;
  int unsigned cycle = 0;
  int unsigned records_seen = 0;
  int unsigned frame_starts_seen = 0;
  int unsigned realigns_seen = 0;
  int unsigned applied_seen = 0;
  int unsigned holds_seen = 0;
  int unsigned epochs_seen = 0;
  int unsigned ties_covered = 0;
  int unsigned ties_due = 0;
  int unsigned tie_cycles[$];
  int unsigned pilot_gap = 0;
  int unsigned gaps_done = 0;
  int unsigned pilot_b_pm = 0;
  int unsigned pilot_b_sent = 0;
  int unsigned far_records = 0;

  function automatic logic is_pilot(input int unsigned input_id);
    return input_id == PILOT_INPUT || input_id == PILOT_B_INPUT;
  endfunction

  function automatic void fail(input string message);
    errors++;
    if (errors <= REPORT_LIMIT) $error("cycle %0d: %s", cycle, message);
  endfunction

  // ---------------------------------------------------------------------
  // Reference model: epochs

  // Model steps wait until the epochs their lane cycle sees are known
  typedef struct {
    int unsigned lane_cycle;
    logic is_watermark;
    tb_event_t e;
    time_t w;
  } deferred_t;

  deferred_t deferred[$];

  function automatic void defer_event(input tb_event_t e);
    deferred_t item;
    item.lane_cycle = cycle;
    item.is_watermark = 1'b0;
    item.e = e;
    item.w = '0;
    deferred.push_back(item);
  endfunction

  function automatic void defer_watermark(input time_t w);
    deferred_t item;
    item.lane_cycle = cycle;
    item.is_watermark = 1'b1;
    item.e = '{default: '0};
    item.w = w;
    deferred.push_back(item);
  endfunction


  logic e0_known;
  logic awaiting_e0;
  logic e0_emitted;
  int unsigned e0_cycle;
  logic frames_modelled = 1'b1;
  time_t e0;
  longint unsigned recip_ref;
  longint unsigned published;

  // The two newest epochs the slot map holds for a lane cycle: an epoch
  // seen published at cycle m is held for events of lane cycles m - 4 on
  logic held_new_valid;
  logic held_old_valid;
  longint unsigned held_new_index;
  longint unsigned held_old_index;

  // Slot and phase of a time against one epoch, 256 n + slot
  function automatic void map_from(input longint unsigned n, input time_t t,
                                   output longint position, output int unsigned phase,
                                   output logic covered);
    longint dt;
    longint unsigned scaled;
    dt = distance(epoch_int(e0, n, period_reg), t);
    if (dt < 0 || dt >= (64'd1 << DT_W)) begin
      position = longint'(n) * 256 - 1;
      phase = 0;
      covered = 1'b0;
      return;
    end
    scaled = longint'(dt) * recip_ref;
    position = longint'(n) * 256 + longint'(scaled >> PRODUCT_SLOT_LSB);
    phase = int'((scaled >> PRODUCT_PHASE_LSB) & 12'hFFF);
    covered = 1'b1;
  endfunction

  // The newer held epoch that is not after the time; an uncovered time
  // goes just before the epoch it was compared with
  function automatic void held_map(input time_t t, output longint position,
                                   output int unsigned phase, output logic covered);
    position = -1;
    phase = 0;
    covered = 1'b0;
    if (!held_new_valid) return;
    if (!earlier(t, epoch_int(e0, held_new_index, period_reg)) || !held_old_valid) begin
      map_from(held_new_index, t, position, phase, covered);
    end else begin
      map_from(held_old_index, t, position, phase, covered);
    end
  endfunction

  // Position of a time on the ideal grid, for planning stimulus
  function automatic void ideal_map(input time_t t, output longint position,
                                    output int unsigned phase, output logic covered);
    longint since;
    longint unsigned k;
    longint dt;
    longint unsigned scaled;
    if (!e0_known || earlier(t, e0)) begin
      position = -1;
      phase = 0;
      covered = 1'b0;
      return;
    end
    since = distance(e0, t);
    k = (longint'(since) << EPOCH_FRAC_W) / longint'(256 * period_reg);
    while (k > 0 && distance(epoch_int(e0, k, period_reg), t) < 0) k--;
    while (distance(epoch_int(e0, k + 1, period_reg), t) >= 0) k++;
    dt = distance(epoch_int(e0, k, period_reg), t);
    if (dt >= (64'd1 << DT_W)) begin
      $fatal(1, "bench: dt %0d of %h does not fit", dt, t);
    end
    scaled = longint'(dt) * recip_ref;
    position = longint'(k) * 256 + longint'(scaled >> PRODUCT_SLOT_LSB);
    phase = int'((scaled >> PRODUCT_PHASE_LSB) & 12'hFFF);
    covered = 1'b1;
  endfunction

  // ---------------------------------------------------------------------
  // Reference model: frames

  typedef struct {
    logic frame_start;
    record_t word0;
    record_t word1;
    logic [SLOT_W-1:0] mapped;
    logic covered;
    sift_cfg_t sift;
    decoy_cfg_t decoy;
    logic restart;
    logic reconfig;
  } expect_t;

  typedef struct {
    int unsigned input_id;
    logic [CODE_W-1:0] code;
  } bg_expect_t;

  expect_t expected[$];
  bg_expect_t expected_bg[$];
  logic [PHASE_W-1:0] expected_resid[$];

  longint len_work;
  int unsigned marker_work;
  int unsigned gate_start_work;
  int unsigned gate_end_work;
  int unsigned ap_work;
  sift_cfg_t sift_work;
  decoy_cfg_t decoy_work;
  logic seed_written_ref;

  // Marks: a write not yet committed, an epoch restart not yet followed by
  // a frame start, and the lone reconfig marks of writes taken while RUN = 0
  logic config_written_ref;
  logic restart_ref;
  int unsigned lone_expected;
  int unsigned lone_seen;
  int unsigned lone_cycle;
  int unsigned reconfigs_seen;
  int unsigned restarts_seen;
  int unsigned lone_dropped;
  decoy_cfg_t lone_decoy[$];
  longint offset_ref;
  longint next_boundary;
  longint frame_begin;
  // Frames start d slots past slot_zero, modulo the LEN in effect. The
  // mapped slot counts from a point and modulus of its own, which only a
  // frame start moves. Until the first frame start after a reset or a
  // restart the point is 0 and the modulus is the LEN in effect.
  longint slot_zero;
  longint map_zero_ref;
  longint map_len_ref;
  logic map_fresh_ref;
  longint last_position;
  longint mark_position;
  longint last_slot;
  longint unsigned frame_ref;
  logic armed_ref;
  longint realign_boundary;
  longint armed_offset_ref;
  logic run_ref;

  function automatic longint shadow_len();
    return 256 * (longint'(len_m1_reg) + 1);
  endfunction

  function automatic longint boundary();
    return armed_ref ? realign_boundary : next_boundary;
  endfunction

  function automatic void commit_config();
    len_work = shadow_len();
    marker_work = marker_reg;
    gate_start_work = gate_start_reg;
    gate_end_work = gate_end_reg;
    ap_work = ap_reg;
    decoy_work = decoy_reg;
    if (map_fresh_ref) map_len_ref = len_work;

    commit_sift();
  endfunction

  // The committed seed mark toggles once at each commit that follows a
  // change of the written mark, so two SIFT_SEED writes never cancel out
  function automatic void commit_sift();
    logic mark;
    mark = sift_work.seed_mark ^ seed_written_ref;
    sift_work = sift_reg;
    sift_work.seed_mark = mark;
    seed_written_ref = 1'b0;
  endfunction

  function automatic void write_sift(input sift_cfg_t value);
    if (value.seed_mark != sift_reg.seed_mark) seed_written_ref = 1'b1;
    sift_reg = value;
  endfunction

  // SIFT_* register values at reset, as the register table gives them
  function automatic sift_cfg_t sift_reset_value();
    sift_cfg_t value;
    value = '0;
    value.drop.unlocked = 1'b1;
    value.drop.afterpulse = 1'b1;
    value.drop.in_marker = 1'b1;
    value.early.stop = 13'd2048;
    value.late.start = 12'd2048;
    value.late.stop = 13'd4096;
    value.accept.stop = 13'd4096;
    value.seed = 32'd1;
    return value;
  endfunction

  // The sifting settings draw from a generator of their own, so the tests'
  // other stimulus stays what it was before the settings existed
  int sift_random_state = 1;

  function automatic logic [31:0] sift_random();
    return 32'($random(sift_random_state));
  endfunction

  function automatic sift_cfg_t random_sift();
    logic [159:0] bits;
    bits = {sift_random(), sift_random(), sift_random(), sift_random(), sift_random()};
    return sift_cfg_t'(bits[$bits(sift_cfg_t)-1:0]);
  endfunction

  // Decoy settings draw from a generator of their own too
  int decoy_random_state = 7;

  function automatic decoy_cfg_t random_decoy();
    logic [31:0] bits;
    bits = 32'($random(decoy_random_state));
    return decoy_cfg_t'(bits[$bits(decoy_cfg_t)-1:0]);
  endfunction

  function automatic void model_reset();
    len_work = 65536;
    marker_work = 1024;
    gate_start_work = 0;
    gate_end_work = 0;
    ap_work = 0;
    sift_work = sift_reset_value();
    decoy_work = DECOY_CFG_RESET;
    config_written_ref = 1'b0;
    restart_ref = 1'b0;
    lone_expected = 0;
    lone_seen = 0;
    lone_decoy.delete();
    seed_written_ref = sift_reg.seed_mark;
    offset_ref = 0;
    next_boundary = 0;
    frame_begin = -65536;
    slot_zero = 0;
    map_zero_ref = 0;
    map_len_ref = 65536;
    map_fresh_ref = 1'b1;
    last_position = -1;
    mark_position = -1;
    last_slot = 0;
    frame_ref = 0;
    armed_ref = 1'b0;
    e0_known = 1'b0;
    awaiting_e0 = 1'b1;
    e0_emitted = 1'b0;
    published = 0;
    held_new_valid = 1'b0;
    held_old_valid = 1'b0;
    deferred.delete();
    expected.delete();
    expected_bg.delete();
    expected_resid.delete();
  endfunction

  function automatic void fire_frame();
    longint at;
    logic realign;
    expect_t item;
    at = boundary();
    realign = armed_ref;
    frame_ref++;
    item.reconfig = config_written_ref;
    item.restart = restart_ref;
    config_written_ref = 1'b0;
    restart_ref = 1'b0;
    commit_config();
    if (armed_ref) offset_ref = armed_offset_ref;
    armed_ref = 1'b0;
    if (offset_ref >= len_work) offset_ref = 0;
    frame_begin = at;
    next_boundary = at + len_work;
    slot_zero = at - offset_ref;
    map_zero_ref = slot_zero;
    map_len_ref = len_work;
    map_fresh_ref = 1'b0;
    last_slot = 0;
    if (run_ref) begin
      item.frame_start = 1'b1;
      item.word0 = pack_frame_first(realign, 1'b0, FRAME_W'(frame_ref));
      item.word1 = pack_frame_second(SERVO_OPEN_LOOP, dco_of(period_reg, dco_shift_reg), '0);
      item.mapped = '0;
      item.covered = 1'b0;
      item.sift = sift_work;
      item.decoy = decoy_work;
      expected.push_back(item);
    end
  endfunction

  function automatic void model_detection(input tb_event_t e);
    longint position;
    int unsigned phase;
    logic covered;
    longint raw;
    longint slot;
    record_flags_t flags;
    expect_t item;
    bg_expect_t sample;
    int unsigned centre;

    held_map(e.time_stamp, position, phase, covered);
    while (position >= boundary()) fire_frame();

    raw  = position - frame_begin;
    slot = raw < 0 ? 0 : (raw >= len_work ? len_work - 1 : raw);
    if (run_ref && raw < -len_work) far_records++;
    if (run_ref && slot < last_slot) slot = last_slot;

    flags.in_gate = in_window(phase, gate_start_work, gate_end_work);
    flags.in_marker = slot < marker_work;
    flags.afterpulse = e.gap < ap_work;
    flags.unlocked = !covered;
    if (run_ref) begin
      item.frame_start = 1'b0;
      item.word0 = pack_detection(INPUT_W'(e.input_id), flags, PHASE_W'(phase), SLOT_W'(slot),
                                  FRAME_W'(frame_ref));
      item.word1 = '0;
      item.mapped = SLOT_W'(modulo(position - map_zero_ref, map_len_ref));
      item.covered = covered;
      item.sift = sift_work;
      item.decoy = decoy_work;
      item.restart = 1'b0;
      item.reconfig = 1'b0;
      expected.push_back(item);
    end
    if (covered && !flags.in_gate) begin
      sample.input_id = e.input_id;
      sample.code = e.code;
      expected_bg.push_back(sample);
    end
    if (covered && flags.in_gate && gate_start_work != gate_end_work) begin
      centre = (gate_start_work + (((gate_end_work - gate_start_work) & 12'hFFF) >> 1)) & 12'hFFF;
      expected_resid.push_back(PHASE_W'(phase - centre));
    end
    last_slot = run_ref ? slot : 0;
    if (position > last_position) last_position = position;
    if (e0_known && e.time_stamp == e0 && covered) ties_covered++;
  endfunction

  function automatic void model_watermark(input time_t w);
    longint position;
    int unsigned phase;
    logic covered;
    if (!frames_modelled) return;
    held_map(w, position, phase, covered);
    if (!covered) return;
    while (position - boundary() >= 1) fire_frame();
    if (position > mark_position) mark_position = position;
  endfunction

  // Furthest point the stream has passed: its last record, a point more
  // than a slot behind the watermark, or with the frame start as well
  function automatic longint stream_position(input logic with_frame);
    longint position;
    position = last_position;
    if (mark_position - 1 > position) position = mark_position - 1;
    if (with_frame && frame_begin > position) position = frame_begin;
    return position;
  endfunction

  // First point after the stream's position where the numbering with this
  // offset starts a frame. The stream has passed its last record, the frame
  // start and every point more than a slot behind the watermark.
  function automatic longint first_start(input longint new_offset);
    longint from;
    from = stream_position(1'b1) + 1;
    return from + modulo(new_offset - modulo(from - slot_zero, len_work), len_work);
  endfunction

  function automatic void model_apply_now(input longint at, input longint new_offset);
    next_boundary = at;
    frame_begin = at - len_work;
    offset_ref = new_offset;
    slot_zero = at - new_offset;
    last_slot = 0;
    armed_ref = 1'b0;
  endfunction

  function automatic void model_arm(input longint new_offset);
    longint at;
    at = first_start(new_offset);
    if (run_ref) begin
      armed_ref = 1'b1;
      realign_boundary = at;
      armed_offset_ref = new_offset;
    end else begin
      model_apply_now(at, new_offset);
    end
  endfunction

  function automatic void model_restart();
    restart_ref = 1'b1;
    if (armed_ref) offset_ref = armed_offset_ref;
    armed_ref = 1'b0;
    next_boundary = offset_ref;
    frame_begin = offset_ref - len_work;
    slot_zero = 0;
    map_zero_ref = 0;
    map_len_ref = len_work;
    map_fresh_ref = 1'b1;
    last_position = -1;
    mark_position = -1;
    e0_known = 1'b0;
    awaiting_e0 = 1'b1;
    e0_emitted = 1'b0;
  endfunction

  // Configuration written while RUN = 0 is taken at once, and a write among
  // it gives a lone reconfig mark unless RUN rises in the next cycle
  function automatic void model_config_written();
    logic lone_written;
    if (run_ref) return;
    lone_written = config_written_ref;
    config_written_ref = 1'b0;
    commit_config();
    if (lone_written) begin
      lone_expected++;
      lone_cycle = cycle;
      lone_decoy.push_back(decoy_work);
    end
    if (offset_ref >= len_work) offset_ref = 0;
    frame_begin = next_boundary - len_work;
    slot_zero   = next_boundary - offset_ref;
  endfunction

  // ---------------------------------------------------------------------
  // Stream generator standing in for the merge

  time_t bound;
  tb_event_t pending[$];
  tb_event_t injected[$];
  logic paused;
  int unsigned rate_pm;
  int unsigned double_pm;
  int unsigned throttle_pm;
  int unsigned gap_max;
  logic pilots_on;
  longint unsigned pilot_limit = 0;
  time_t pilot_start;
  longint unsigned pilot_number;
  time_t next_pilot;
  int unsigned jitter_u;
  time_t watermark_out;
  int unsigned lazy_period = 0;
  time_t watermark_history[HISTORY];


  function automatic void plan_pilots(input time_t first);
    pilots_on = 1'b1;
    gaps_done = 0;
    pilot_start = first;
    pilot_number = 0;
    next_pilot = first;
  endfunction

  function automatic void insert_sorted(ref tb_event_t list[$], input tb_event_t e);
    int index;
    index = list.size();
    while (index > 0 && event_before(e, list[index-1])) index--;
    list.insert(index, e);
  endfunction

  function automatic void inject(input time_t t, input int unsigned input_id,
                                 input int unsigned gap);
    tb_event_t e;
    e.time_stamp = t;
    e.input_id = input_id;
    e.code = CODE_W'($urandom());
    e.gap = GAP_W'(gap);
    insert_sorted(injected, e);
  endfunction

  function automatic void generate_slice(input time_t low, input time_t high);
    tb_event_t slice[$];
    tb_event_t e;
    int unsigned count;
    longint jitter;
    count = 0;
    if ($urandom_range(999) < rate_pm) count = $urandom_range(999) < double_pm ? 2 : 1;
    for (int i = 0; i < count; i++) begin
      e.time_stamp = low + time_t'($urandom_range(TICK_U - 1));
      e.input_id = $urandom_range(NUM_DATA_INPUTS - 1);
      e.code = CODE_W'($urandom());
      e.gap = GAP_W'($urandom_range(gap_max));
      insert_sorted(slice, e);
    end
    while (injected.size() > 0 && earlier(
        injected[0].time_stamp, high
    )) begin
      insert_sorted(slice, injected.pop_front());
    end
    while (pilots_on && earlier(
        next_pilot, high
    )) begin
      e.time_stamp = next_pilot;
      e.input_id = PILOT_INPUT;
      e.code = '0;
      e.gap = '1;
      insert_sorted(slice, e);
      if (awaiting_e0) begin
        e0 = next_pilot;
        e0_known = 1'b1;
        awaiting_e0 = 1'b0;
      end
      pilot_number++;
      if (pilot_limit != 0 && pilot_number >= pilot_limit) pilots_on = 1'b0;
      jitter = longint'($urandom_range(2 * jitter_u)) - longint'(jitter_u);
      next_pilot = epoch_int(pilot_start, pilot_number, period_reg) + time_t'(jitter);
    end
    foreach (slice[i]) pending.push_back(slice[i]);
  endfunction

  // One cycle of the stand-in merge; a hold seen at this edge empties the next cycle
  always @(posedge clk) begin
    logic [LANES-1:0] valid;
    lane_event_t [LANES-1:0] lane;
    int unsigned allowed;
    time_t low;
    cycle++;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: test ran past %0d cycles", WATCHDOG_CYCLES);
    valid = '0;
    lane  = '0;
    if (rst_n) begin
      if (!lanes.ready) holds_seen++;
      if (!paused) begin
        low   = bound;
        bound = bound + time_t'(TICK_U);
        generate_slice(low, bound);
      end
      allowed = !lanes.ready ? 0 : ($urandom_range(999) < throttle_pm ? $urandom_range(1) : 2);
      for (int slot = 0; slot < LANES; slot++) begin
        // Cycles held back in front of the pilot of epoch 0
        if (slot < allowed && pending.size() > 0 && pending[0].input_id == PILOT_INPUT
            && e0_known && !e0_emitted && pending[0].time_stamp == e0 && gaps_done < pilot_gap) begin
          gaps_done++;
          break;
        end
        if (slot < allowed && pending.size() > 0) begin
          tb_event_t e;
          e = pending.pop_front();
          valid[slot] = 1'b1;
          lane[slot].input_id = INPUT_W'(e.input_id);
          lane[slot].time_stamp = e.time_stamp;
          lane[slot].code = e.code;
          lane[slot].gap = e.gap;
          if (e.input_id == PILOT_INPUT && e0_known && !e0_emitted && e.time_stamp == e0) begin
            e0_emitted = 1'b1;
            e0_cycle   = cycle;

            // Ties are covered up to five lane cycles ahead of the pilot
            foreach (tie_cycles[i]) if (cycle - tie_cycles[i] <= TIE_WINDOW) ties_due++;
            tie_cycles.delete();
          end
          if (!is_pilot(e.input_id) && e0_known && !e0_emitted && e.time_stamp == e0) begin
            tie_cycles.push_back(cycle);
          end
          if (e.input_id == PILOT_B_INPUT) pilot_b_sent++;
          if (!is_pilot(e.input_id)) defer_event(e);
        end
      end
      if (lazy_period == 0 || cycle % lazy_period == 0) begin
        watermark_out = pending.size() > 0 ? pending[0].time_stamp : bound;
      end
      watermark_history[cycle%HISTORY] = watermark_out;
      defer_watermark(watermark_out);
    end
    lanes.valid <= valid;
    lanes.lane <= lane;
    lanes.watermark <= watermark_out;
  end

  // Pilot B events in the next slice, drawn in a process of their own so
  // that the rest of the stream draws the same numbers as without them
  always @(negedge clk) begin
    if (rst_n && !paused && pilot_b_pm != 0 && $urandom_range(999) < pilot_b_pm) begin
      inject(bound + time_t'($urandom_range(TICK_U - 1)), PILOT_B_INPUT, GAP_W'('1));
    end
  end

  // ---------------------------------------------------------------------
  // Monitors

  // The run state on the record path is RUN one cycle late: it falls once
  // per fall of RUN, in the cycle after the last record of the run
  logic run_reg_before;
  longint unsigned run_falls_written;
  longint unsigned run_falls_seen;
  logic run_seen_before;

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg_before = 1'b0;
      run_falls_written = 0;
      run_falls_seen = 0;
    end else begin
      if (rec.run !== run_reg_before) begin
        fail($sformatf("rec.run %b, RUN was %b in the cycle before", rec.run, run_reg_before));
      end
      if ((rec.valid != '0 || rec.frame_start) && !rec.run) fail("a record with rec.run low");
      if (run_reg_before && !slot_ctl.run) run_falls_written++;
      if (run_seen_before && !rec.run) run_falls_seen++;
      run_reg_before = slot_ctl.run;
    end
    run_seen_before = rst_n && rec.run;
  end

  always @(posedge clk) begin
    expect_t item;
    if (rst_n) begin
      if (rec.frame_start) begin
        frame_starts_seen++;
        if (rec.word[0][REC_FLAGS_LSB+FRAME_FLAG_REALIGN]) realigns_seen++;
        if (expected.size() == 0) begin
          fail($sformatf("unexpected frame start %h %h", rec.word[0], rec.word[1]));
        end else begin
          item = expected.pop_front();
          if (rec.reconfig) reconfigs_seen++;
          if (rec.restart) restarts_seen++;
          if (item.frame_start && (item.restart != rec.restart || item.reconfig != rec.reconfig
              || item.decoy != rec.decoy_cfg)) begin
            fail($sformatf(
                 "frame start %h: restart %0b reconfig %0b decoy %h, expected %0b %0b %h",
                 rec.word[0],
                 rec.restart,
                 rec.reconfig,
                 rec.decoy_cfg,
                 item.restart,
                 item.reconfig,
                 item.decoy
                 ));
          end
          if (item.frame_start && item.sift != rec.sift_cfg) begin
            fail($sformatf(
                 "frame start %h carries sifting settings %h, expected %h",
                 rec.word[0],
                 rec.sift_cfg,
                 item.sift
                 ));
          end
          if (!item.frame_start || item.word0 !== rec.word[0] || item.word1 !== rec.word[1]) begin
            fail($sformatf(
                 "frame start %h %h, expected %s %h %h",
                 rec.word[0],
                 rec.word[1],
                 item.frame_start ? "frame start" : "detection",
                 item.word0,
                 item.word1
                 ));
          end
        end
      end else begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (rec.valid[lane]) begin
            records_seen++;
            if (expected.size() == 0) begin
              fail($sformatf("unexpected record %h on lane %0d", rec.word[lane], lane));
            end else begin
              item = expected.pop_front();
              if (!item.frame_start && item.decoy != rec.decoy_cfg) begin
                fail($sformatf(
                     "record %h carries decoy settings %h, expected %h",
                     rec.word[lane],
                     rec.decoy_cfg,
                     item.decoy
                     ));
              end
              if (!item.frame_start && (item.covered != rec.covered[lane]
                  || item.sift != rec.sift_cfg)) begin
                fail($sformatf(
                     "record %h on lane %0d: covered %0b, settings %h, expected %0b, %h",
                     rec.word[lane],
                     lane,
                     rec.covered[lane],
                     rec.sift_cfg,
                     item.covered,
                     item.sift
                     ));
              end
              if (item.frame_start || item.word0 !== rec.word[lane]
                  || item.mapped != rec.mapped_slot[lane]) begin
                fail($sformatf(
                     "record %h m %0d on lane %0d, expected %s %h m %0d",
                     rec.word[lane],
                     rec.mapped_slot[lane],
                     lane,
                     item.frame_start ? "frame start" : "detection",
                     item.word0,
                     item.mapped
                     ));
              end
            end
          end
        end
      end

      // Marks away from a frame start: a lone reconfig outside a run, with
      // the settings it took
      if (!rec.frame_start && rec.restart) fail("restart mark without a frame start");
      if (!rec.frame_start && rec.reconfig) begin
        lone_seen++;
        if (rec.run || rec.valid != '0) fail("lone reconfig mark inside a run or with a record");
        if (lone_seen > lone_expected || lone_decoy.size() == 0) begin
          fail("lone reconfig mark with no write taken while RUN = 0");
        end else begin
          decoy_cfg_t want;
          want = lone_decoy.pop_front();
          if (rec.decoy_cfg != want) begin
            fail($sformatf(
                 "lone reconfig mark with decoy settings %h, expected %h", rec.decoy_cfg, want));
          end
        end
      end

      for (int lane = 0; lane < LANES; lane++) begin
        if (bg.valid[lane]) begin
          if (expected_bg.size() == 0) begin
            fail("unexpected background sample");
          end else begin
            bg_expect_t sample;
            sample = expected_bg.pop_front();
            if (bg.input_id[lane] != INPUT_W'(sample.input_id) || bg.code[lane] != sample.code) begin
              fail($sformatf(
                   "background sample %0d/%h, expected %0d/%h",
                   bg.input_id[lane],
                   bg.code[lane],
                   sample.input_id,
                   sample.code
                   ));
            end
          end
        end
        if (resid.valid[lane]) begin
          if (expected_resid.size() == 0) begin
            fail("unexpected residual");
          end else begin
            logic [PHASE_W-1:0] value;
            value = expected_resid.pop_front();
            if (resid.residual[lane] != value) begin
              fail($sformatf("residual %0d, expected %0d", resid.residual[lane], value));
            end
          end
        end
      end
      if (offset.applied) applied_seen++;
    end
  end

  // Half-pilot point of epoch k, where epoch k + 1 is due
  function automatic time_t half_point(input longint unsigned k);
    return e0 + time_t'((epoch_step(k, period_reg) + 128 * period_reg) >> EPOCH_FRAC_W);
  endfunction

  // Epochs against the reference: E_k, fraction, index, period, R, DCO word
  // and the cycle of each publish. An epoch already on its way when a
  // restart is written belongs to the dropped series. Then the model takes
  // every lane cycle whose epochs are now known.
  int unsigned model_cycle = 0;
  int unsigned last_publish;
  logic dco_due = 1'b0;
  logic signed [DCO_W-1:0] dco_expected;

  // A detection at exactly epoch 0 that saw no epoch waits for it
  function automatic logic tie_waits(input deferred_t item);
    return !item.is_watermark && !held_new_valid && e0_known && item.e.time_stamp == e0
        && model_cycle < item.lane_cycle + TIE_LAG;
  endfunction

  always @(posedge clk) begin
    model_cycle++;

    // The DCO port follows each publish by a cycle
    if (rst_n && dco_due && (!dco_strobe || dco_word != dco_expected)) begin
      fail($sformatf("DCO strobe %0d word %0d, expected %0d", dco_strobe, dco_word, dco_expected));
    end
    dco_due = 1'b0;

    if (rst_n && epoch.restart) begin
      published = 0;
      held_new_valid = 1'b0;
      held_old_valid = 1'b0;
      model_restart();
    end
    if (rst_n && epoch.publish && !epoch.restart && servo_ctl.restart) begin
      held_old_valid = held_new_valid;
      held_old_index = held_new_index;
      held_new_valid = 1'b1;
      held_new_index = published;
      published++;
    end
    if (rst_n && epoch.publish && !epoch.restart && !servo_ctl.restart) begin
      epochs_seen++;
      if (published == 0) begin
        if (!e0_emitted || e0_cycle + PILOT_LAG != model_cycle) begin
          fail($sformatf("epoch 0 seen at %0d, its pilot emitted at %0d", model_cycle, e0_cycle));
        end
      end else if (earlier(
              watermark_history[(model_cycle-WATERMARK_LAG)%HISTORY], half_point(published - 1)
          )) begin
        fail($sformatf(
             "epoch %0d published before the watermark reached %h",
             published,
             half_point(
                 published - 1
             )
             ));
      end else if (model_cycle != last_publish + PUBLISH_SPACING && !earlier(
              watermark_history[(model_cycle-WATERMARK_LAG-1)%HISTORY], half_point(published - 1)
          )) begin
        fail($sformatf("epoch %0d published a cycle late", published));
      end
      last_publish = model_cycle;
      dco_due = 1'b1;
      dco_expected = dco_of(period_reg, dco_shift_reg);
      if (!e0_known) begin
        fail("epoch published before any pilot");
      end else if (epoch.bundle.epoch != epoch_int(
              e0, published, period_reg
          ) || epoch.bundle.epoch_frac != epoch_frac(
              published, period_reg
          ) || epoch.bundle.pilot_index != PILOT_INDEX_W'(published) ||
              epoch.bundle.period != PERIOD_W'(period_reg) ||
              epoch.bundle.recip != RECIP_W'(recip_ref) || epoch.bundle.dco_word != dco_of(
              period_reg, dco_shift_reg
          )) begin
        fail($sformatf(
             "epoch %0d: %h.%h index %0d R %h DCO %0d, expected %h.%h R %h DCO %0d",
             published,
             epoch.bundle.epoch,
             epoch.bundle.epoch_frac,
             epoch.bundle.pilot_index,
             epoch.bundle.recip,
             epoch.bundle.dco_word,
             epoch_int(
                 e0, published, period_reg
             ),
             epoch_frac(
                 published, period_reg
             ),
             recip_ref,
             dco_of(
                 period_reg, dco_shift_reg
             )
             ));
      end
      held_old_valid = held_new_valid;
      held_old_index = held_new_index;
      held_new_valid = 1'b1;
      held_new_index = published;
      published++;
    end
    while (rst_n && deferred.size() > 0 && deferred[0].lane_cycle + HOLD_LAG <= model_cycle
        && !tie_waits(
        deferred[0]
    )) begin
      deferred_t item;
      item = deferred.pop_front();
      if (item.is_watermark) begin
        model_watermark(item.w);
      end else begin
        model_detection(item.e);
      end
    end
  end

  // ---------------------------------------------------------------------
  // Sequences

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic apply_reset(input int unsigned length);
    @(negedge clk);
    rst_n = 1'b0;
    pending.delete();
    injected.delete();
    repeat (length) @(negedge clk);
    model_reset();
    run_ref = run_reg;
    if (!run_ref) commit_config();
    rst_n = 1'b1;
  endtask

  task automatic set_period(input longint unsigned period);
    period_reg = period;
    recip_ref  = recip_of(period);
  endtask

  // Stop the stream, let every emitted event leave, act, then go on
  task automatic pause();
    paused = 1'b1;
    while (pending.size() > 0) @(posedge clk);
    wait_cycles(SETTLE);
  endtask

  task automatic resume();
    wait_cycles(SETTLE);
    paused = 1'b0;
  endtask

  // Write pulses for one cycle, with the values just written; a pulse set
  // again at the next edge keeps it high
  int unsigned pulse_generation = 0;

  task automatic config_pulse(input logic config_write, input logic decoy_write);
    int unsigned mine;
    config_write_reg = config_write;
    decoy_write_reg = decoy_write;
    config_written_ref = 1'b1;
    pulse_generation++;
    mine = pulse_generation;
    fork
      begin
        @(negedge clk);
        if (pulse_generation == mine) begin
          config_write_reg = 1'b0;
          decoy_write_reg  = 1'b0;
        end
      end
    join_none
  endtask

  task automatic write_config(input int unsigned len_m1, input int unsigned marker,
                              input int unsigned gate_start, input int unsigned gate_end,
                              input int unsigned ap);
    @(negedge clk);
    len_m1_reg = len_m1;
    marker_reg = marker;
    gate_start_reg = gate_start;
    gate_end_reg = gate_end;
    ap_reg = ap;
    write_sift(random_sift());
    config_pulse(1'b1, 1'b0);
    model_config_written();
  endtask


  // A write of the decoy settings, the same values or new ones
  task automatic write_decoy(input decoy_cfg_t value);
    @(negedge clk);
    decoy_reg = value;
    config_pulse(1'b0, 1'b1);
    model_config_written();
  endtask

  // Two SIFT_SEED writes in a row: the written mark toggles back
  task automatic write_seed_twice();
    sift_cfg_t value;
    value = sift_reg;
    repeat (2) begin
      @(negedge clk);
      value.seed_mark = !value.seed_mark;
      value.seed = sift_random();
      write_sift(value);
      config_pulse(1'b1, 1'b0);
    end
    model_config_written();
  endtask

  task automatic set_run(input logic value);
    @(negedge clk);
    run_reg = value;
    run_ref = value;
    if (value && lone_expected > lone_seen && cycle == lone_cycle + 1) begin
      lone_expected--;
      lone_dropped++;
      void'(lone_decoy.pop_back());
    end
    if (!value) begin
      model_config_written();
      if (armed_ref) model_apply_now(realign_boundary, armed_offset_ref);
    end
  endtask

  task automatic arm(input int unsigned value, input logic from_sync);
    @(negedge clk);
    model_arm(value);
    if (from_sync) begin
      offset.offset = SLOT_W'(value);
      offset.arm = 1'b1;
    end else begin
      slot_ctl.offset = SLOT_W'(value);
      slot_ctl.offset_arm = 1'b1;
    end
    @(negedge clk);
    offset.arm = 1'b0;
    slot_ctl.offset_arm = 1'b0;
  endtask

  task automatic restart_servo();
    @(negedge clk);
    servo_ctl.restart = 1'b1;
    @(negedge clk);
    servo_ctl.restart = 1'b0;
  endtask

  // A time a little into a slot position of the planned pilot grid
  function automatic time_t slot_time(input longint position, input int unsigned into);
    longint unsigned fixed;
    fixed = longint'(position) * period_reg;
    return pilot_start + time_t'((fixed + FRAC_MASK) >> EPOCH_FRAC_W) + time_t'(into);
  endfunction

  // Detections on both sides of a slot position, where the stream has not been
  function automatic void inject_around(input longint position);
    for (longint near = position - 1; near <= position + 1; near++) begin
      for (int unsigned into = 2; into < 400; into += 297) begin
        time_t t;
        t = slot_time(near, into);
        if (near >= 0 && !earlier(t, bound + time_t'(TICK_U))) begin
          inject(t, $urandom_range(NUM_DATA_INPUTS - 1), $urandom_range(gap_max));
        end
      end
    end
  endfunction

  // Gate, marker and afterpulse limits that detections of the next frame
  // sit exactly on, written now and taken at that frame's start
  task automatic write_edges(input int unsigned marker);
    longint middle;
    int unsigned phase_at[3];
    int unsigned into_at[3];
    longint position;
    logic covered;
    middle  = next_boundary + len_work / 2;
    into_at = '{100, 300, 500};
    foreach (into_at[i]) ideal_map(slot_time(middle, into_at[i]), position, phase_at[i], covered);
    for (int i = 0; i < 3; i++) begin
      for (int step = -1; step <= 1; step++) begin
        inject(slot_time(middle, into_at[i] + step), $urandom_range(NUM_DATA_INPUTS - 1),
               ap_reg + step);
      end
    end
    inject_around(next_boundary + marker);
    write_config(len_m1_reg, marker, phase_at[0], phase_at[2], ap_reg);
  endtask

  // Two detections on the lanes at the first clock edge out of reset
  task automatic first_cycle_events();
    tb_event_t first[LANES];
    for (int lane = 0; lane < LANES; lane++) begin
      first[lane].time_stamp = bound - time_t'(3000 - 2000 * lane);
      first[lane].input_id = 3 + 3 * lane;
      first[lane].code = CODE_W'($urandom());
      first[lane].gap = GAP_W'(5 + lane);
      lanes.lane[lane].input_id = INPUT_W'(first[lane].input_id);
      lanes.lane[lane].time_stamp = first[lane].time_stamp;
      lanes.lane[lane].code = first[lane].code;
      lanes.lane[lane].gap = first[lane].gap;
      defer_event(first[lane]);
    end
    lanes.valid = '1;
    lanes.watermark = bound;
    watermark_out = bound;
    defer_watermark(bound);
  endtask

  // Cycles for a number of frames of the working length
  function automatic int unsigned frame_cycles(input real frames);
    return int'(frames * real'(len_work) * real'(period_reg) / 4194304.0 / real'(TICK_U)) + 1;
  endfunction

  // Reset, program the frame while RUN = 0, start RUN and plan the pilot
  task automatic bring_up(input int unsigned len_m1, input int unsigned marker,
                          input int unsigned gate_start, input int unsigned gate_end,
                          input int unsigned ap, input int unsigned frame_offset,
                          input int unsigned lead_cycles);
    int unsigned rate;
    rate = rate_pm;
    rate_pm = 0;
    apply_reset(8);
    wait_cycles(RECIP_WAIT);
    write_config(len_m1, marker, gate_start, gate_end, ap);
    if (frame_offset != 0) arm(frame_offset, 1'b0);
    wait_cycles(8);
    set_run(1'b1);
    plan_pilots(bound + time_t'(lead_cycles * TICK_U + $urandom_range(TICK_U - 1)));
    rate_pm = rate;
  endtask

  task automatic finish_stream();
    rate_pm = 0;
    wait_cycles(frame_cycles(0.3) + 64);
    pause();
    wait_cycles(SETTLE);
  endtask

  task automatic check_end();
    if (expected.size() != 0) fail($sformatf("%0d expected words never came", expected.size()));
    if (expected_bg.size() != 0)
      fail($sformatf("%0d background samples missing", expected_bg.size()));
    if (expected_resid.size() != 0) fail($sformatf("%0d residuals missing", expected_resid.size()));
    if (slot_ctl.frame_number != FRAME_W'(frame_ref)) begin
      fail($sformatf("frame number %0d, expected %0d", slot_ctl.frame_number, frame_ref));
    end
    if (slot_ctl.offset_active != SLOT_W'(offset_ref)) begin
      fail($sformatf("offset in effect %0d, expected %0d", slot_ctl.offset_active, offset_ref));
    end
    if (slot_ctl.offset_pending != armed_ref) fail("offset pending flag wrong");
    if (lone_seen != lone_expected) begin
      fail($sformatf("%0d lone reconfig marks, expected %0d", lone_seen, lone_expected));
    end
  endtask

  // ---------------------------------------------------------------------
  // Tests

  task automatic test_offsets();
    int unsigned frame_offset;
    int unsigned len_m1;
    if (!$value$plusargs("offset=%d", frame_offset)) frame_offset = 0;
    if (!$value$plusargs("len_m1=%d", len_m1)) len_m1 = 255;
    rate_pm = 250;
    double_pm = 300;
    throttle_pm = 100;
    bring_up(len_m1, 1024, 1000, 3000, 40, frame_offset, 40);
    for (int frame = 0; frame < 3; frame++) inject_around(frame_offset + frame * len_work);
    wait_cycles(frame_cycles(real'(frame_offset) / real'(len_work) + 2.3));
    finish_stream();
    if (frame_ref < 2) fail($sformatf("only %0d frames passed", frame_ref));
  endtask

  task automatic test_realign();
    rate_pm = 400;
    double_pm = 300;
    throttle_pm = 50;
    bring_up(3, 100, 0, 0, 30, 0, 30);
    wait_cycles(frame_cycles(2.4));

    // First lock, then a +1 and a -1 slip, one of them from frame sync
    pause();
    arm(300, 1'b0);
    inject_around(realign_boundary);
    inject_around(next_boundary);
    resume();
    wait_cycles(frame_cycles(2.2));
    pause();
    arm(301, 1'b1);
    inject_around(realign_boundary);
    inject_around(next_boundary);
    resume();
    wait_cycles(frame_cycles(2.6));
    pause();
    arm(300, 1'b0);
    inject_around(realign_boundary);
    inject_around(next_boundary);
    resume();
    wait_cycles(frame_cycles(1.7));

    // The new numbering would start a frame exactly at the last record
    pause();
    arm(int'(modulo(last_position - slot_zero, len_work)), 1'b0);
    inject_around(realign_boundary);
    resume();
    wait_cycles(frame_cycles(1.6));

    // A newer offset replaces an armed one
    pause();
    arm(900, 1'b1);
    wait_cycles(10);
    arm(20, 1'b0);
    resume();
    wait_cycles(frame_cycles(2.5));
    finish_stream();
    if (realigns_seen != 5) fail($sformatf("%0d realignments, expected 5", realigns_seen));
  endtask

  task automatic test_sparse();
    rate_pm = 30;
    double_pm = 0;
    throttle_pm = 0;
    bring_up(0, 40, 0, 0, 0, 100, 30);
    wait_cycles(300);

    // No detections over several one-pilot frames: frame starts by the watermark
    rate_pm = 0;
    wait_cycles(frame_cycles(6.5));
    rate_pm = 30;
    wait_cycles(200);

    // The stream stops with the watermark frozen, then runs on
    pause();
    wait_cycles(200);
    resume();
    rate_pm = 0;
    wait_cycles(frame_cycles(3.2));

    // Longer frames, mostly empty
    pause();
    write_config(1, 300, 0, 0, 0);
    resume();
    rate_pm = 10;
    wait_cycles(frame_cycles(5.0));
    finish_stream();
    if (frame_ref < 12) fail($sformatf("only %0d frames passed", frame_ref));
  endtask

  task automatic test_config();
    rate_pm = 500;
    double_pm = 300;
    throttle_pm = 50;
    gap_max = 120;
    bring_up(3, 200, 500, 2500, 60, 0, 30);
    wait_cycles(frame_cycles(1.5));

    // Written mid-frame, taken at the next frame start
    pause();
    write_config(3, 200, 500, 2500, 25);
    resume();
    wait_cycles(frame_cycles(2.1));
    pause();
    write_config(2, 700, 3900, 300, 90);
    resume();
    wait_cycles(frame_cycles(2.5));
    pause();
    write_config(5, 0, 1234, 1234, 0);
    resume();
    wait_cycles(frame_cycles(2.5));

    // Two seed writes in one frame, and the commit still marks a new seed
    pause();
    write_seed_twice();
    resume();
    wait_cycles(frame_cycles(2.5));
    finish_stream();
  endtask

  task automatic test_flags();
    rate_pm = 600;
    double_pm = 400;
    throttle_pm = 0;
    gap_max = 40;
    bring_up(3, 5, 600, 3501, 20, 17, 150);

    // Detections tied with the first pilot go ahead of it, one lane cycle early
    for (int input_id = 0; input_id < 3; input_id++) inject(pilot_start, input_id, 1000);
    wait_cycles(frame_cycles(1.8));
    pause();
    write_config(3, 5, 3500, 601, 20);
    resume();
    wait_cycles(frame_cycles(1.2));
    pause();
    write_edges(37);
    resume();
    wait_cycles(frame_cycles(1.6));
    pause();
    write_config(3, 1024, 1000, 1000, 0);
    resume();
    wait_cycles(frame_cycles(1.3));
    pause();
    write_config(3, 0, 4095, 1, 41);
    resume();
    wait_cycles(frame_cycles(1.6));
    finish_stream();
  endtask

  // Detections on every input tied with epoch 0 go ahead of its pilot over
  // four lane cycles, after reset and again after a restart, with the pilot
  // held back by a number of empty lane cycles
  task automatic test_first_tie();
    if (!$value$plusargs("pilot_gap=%d", pilot_gap)) pilot_gap = 0;
    rate_pm = 300;
    double_pm = 300;
    throttle_pm = 0;
    gap_max = 50;
    bring_up(3, 100, 3000, 1000, 20, 0, 40);
    for (int input_id = 0; input_id < NUM_DATA_INPUTS; input_id++)
      inject(pilot_start, input_id, 900);
    wait_cycles(frame_cycles(1.4));
    pause();
    restart_servo();
    plan_pilots(bound + time_t'(60 * TICK_U + 999));
    for (int input_id = 0; input_id < NUM_DATA_INPUTS; input_id++)
      inject(pilot_start, input_id, 900);
    resume();
    wait_cycles(frame_cycles(1.4));
    finish_stream();
    if (pilot_gap <= 1 && ties_due != 2 * NUM_DATA_INPUTS) begin
      fail($sformatf(
           "%0d detections tied with epoch 0 in reach, expected %0d", ties_due, 2 * NUM_DATA_INPUTS
           ));
    end
    $display("%0d of %0d detections at epoch 0 covered", ties_covered, 2 * NUM_DATA_INPUTS);
    if (ties_covered != ties_due) begin
      fail($sformatf("%0d detections at epoch 0 covered, expected %0d", ties_covered, ties_due));
    end
  endtask

  task automatic test_wrap();
    rate_pm = 400;
    double_pm = 300;
    throttle_pm = 50;
    bound = time_t'(0) - time_t'(64'd2500 * TICK_U);
    bring_up(3, 100, 200, 3000, 10, 700, 30);
    wait_cycles(5000);
    finish_stream();
    if (!earlier(bound, time_t'(64'd1 << 40))) begin
      fail("the stream did not cross the time wrap");
    end
  endtask

  // A watermark that lags by up to 24 cycles makes epochs late, so events
  // past a due epoch carry into the next pilot; a longer lag puts some out
  // of dt's range
  task automatic test_lazy();
    rate_pm = 500;
    double_pm = 300;
    throttle_pm = 30;
    bring_up(3, 300, 200, 2900, 25, 600, 30);
    lazy_period = 24;
    wait_cycles(frame_cycles(6.0));
    pause();
    arm(1000, 1'b0);
    resume();
    wait_cycles(frame_cycles(3.0));

    // Over 44 cycles of lag: dt leaves its 18 bits before the next epoch
    lazy_period = 60;
    wait_cycles(frame_cycles(3.0));
    lazy_period = 0;
    finish_stream();
  endtask

  task automatic test_nonpow2();
    rate_pm = 60;
    double_pm = 0;
    throttle_pm = 0;
    bring_up(2, 300, 0, 0, 0, 500, 30);
    wait_cycles(frame_cycles(90.0));
    finish_stream();
  endtask

  task automatic test_run();
    rate_pm = 400;
    double_pm = 300;
    throttle_pm = 50;
    bring_up(3, 100, 0, 2048, 30, 0, 30);
    wait_cycles(frame_cycles(1.5));

    // RUN = 0: nothing comes out, numbering and commits run on
    pause();
    set_run(1'b0);
    resume();
    wait_cycles(frame_cycles(2.3));
    pause();
    arm(333, 1'b0);
    write_config(4, 64, 100, 900, 12);
    resume();
    wait_cycles(frame_cycles(0.7));

    // A shorter frame taken at once, then RUN again
    pause();
    write_config(1, 64, 100, 900, 12);
    set_run(1'b1);
    resume();
    wait_cycles(frame_cycles(1.6));

    // An offset armed while running takes effect when RUN drops
    pause();
    arm(10, 1'b1);
    wait_cycles(5);
    set_run(1'b0);
    wait_cycles(20);
    set_run(1'b1);
    resume();
    wait_cycles(frame_cycles(2.2));
    finish_stream();
    if (applied_seen != 2) fail($sformatf("%0d offsets applied, expected 2", applied_seen));
  endtask

  // RUN = 0 about 350 slots into a frame of 2,048 slots, LEN 256 taken at
  // once 30 cycles later and RUN = 1 30 cycles after that. The numbering in
  // effect keeps its next boundary, so the first detections of the run come
  // about 1,300 slots before it, five times the new LEN.
  task automatic test_len_run0();
    rate_pm = 400;
    double_pm = 300;
    throttle_pm = 50;
    bring_up(7, 100, 0, 0, 30, 0, 30);
    wait_cycles(frame_cycles(1.28));
    pause();
    set_run(1'b0);
    resume();
    wait_cycles(30);
    pause();
    write_config(0, 10, 0, 0, 30);
    resume();
    wait_cycles(30);
    pause();
    set_run(1'b1);
    resume();
    wait_cycles(frame_cycles(10.0));
    finish_stream();
  endtask

  task automatic test_restart();
    rate_pm = 400;
    double_pm = 300;
    throttle_pm = 50;
    bring_up(3, 100, 0, 0, 30, 250, 30);
    wait_cycles(frame_cycles(2.4));
    pause();
    restart_servo();
    resume();
    wait_cycles(frame_cycles(2.6));

    // A pilot that does not land on the old grid
    pause();
    restart_servo();
    plan_pilots(bound + time_t'(60 * TICK_U + 1234));
    resume();
    wait_cycles(frame_cycles(2.2));
    finish_stream();
  endtask

  // Frame marks: writes of each kind, alone, together, of the same values
  // and while RUN = 0, and restarts while running and stopped
  task automatic test_marks();
    rate_pm = 400;
    double_pm = 300;
    throttle_pm = 50;
    bring_up(3, 100, 0, 0, 30, 0, 30);
    wait_cycles(frame_cycles(1.5));

    pause();
    write_decoy(random_decoy());
    resume();
    wait_cycles(frame_cycles(1.2));
    pause();
    write_decoy(decoy_reg);
    resume();
    wait_cycles(frame_cycles(1.2));
    pause();
    write_config(len_m1_reg, marker_reg, gate_start_reg, gate_end_reg, ap_reg);
    resume();
    wait_cycles(frame_cycles(1.2));

    // Two writes in one frame give one mark, and frames without a write none
    pause();
    write_decoy(random_decoy());
    wait_cycles(7);
    write_config(len_m1_reg, marker_reg, 100, 900, ap_reg);
    resume();
    wait_cycles(frame_cycles(2.3));

    // Restarts, one with a write in the same frame
    pause();
    restart_servo();
    resume();
    wait_cycles(frame_cycles(2.6));
    pause();
    restart_servo();
    write_decoy(random_decoy());
    resume();
    wait_cycles(frame_cycles(2.6));

    // While RUN = 0 every write gives a lone mark, except one that RUN
    // meets in the next cycle
    pause();
    set_run(1'b0);
    wait_cycles(10);
    write_decoy(random_decoy());
    wait_cycles(10);
    write_config(len_m1_reg, marker_reg, 200, 1900, ap_reg);
    wait_cycles(3);
    write_decoy(decoy_reg);
    wait_cycles(1);
    write_decoy(random_decoy());
    set_run(1'b1);
    resume();
    wait_cycles(frame_cycles(1.5));

    // A write while running, taken when RUN falls
    pause();
    write_decoy(random_decoy());
    wait_cycles(5);
    set_run(1'b0);
    wait_cycles(20);
    set_run(1'b1);
    resume();
    wait_cycles(frame_cycles(1.5));

    // A restart while RUN = 0, whose frame start is not sent
    pause();
    set_run(1'b0);
    restart_servo();
    resume();
    wait_cycles(frame_cycles(1.6));
    pause();
    set_run(1'b1);
    resume();
    wait_cycles(frame_cycles(1.5));
    finish_stream();
    if (restarts_seen < 2 || reconfigs_seen < 5 || lone_seen < 5 || lone_dropped != 1) begin
      fail($sformatf(
           "%0d restart marks, %0d reconfig marks, %0d lone and %0d dropped",
           restarts_seen,
           reconfigs_seen,
           lone_seen,
           lone_dropped
           ));
    end
  endtask

  // A restart late in a frame, where the uncovered records and the first
  // records of the new epochs would wrap below the last slot in frame; an
  // armed offset takes effect at the restart
  task automatic test_restart_floor();
    int unsigned frame_offset;
    int unsigned armed_offset;
    if (!$value$plusargs("offset=%d", frame_offset)) frame_offset = 0;
    if (!$value$plusargs("arm=%d", armed_offset)) armed_offset = 0;
    rate_pm = 400;
    double_pm = 300;
    throttle_pm = 50;
    bring_up(3, 100, 0, 0, 30, frame_offset, 30);
    wait_cycles(frame_cycles(1.3));
    while (last_slot < len_work - 60) @(posedge clk);
    pause();
    if (armed_offset != 0) arm(armed_offset, 1'b0);
    restart_servo();
    plan_pilots(bound + time_t'(50 * TICK_U + 4321));
    resume();
    wait_cycles(frame_cycles(2.2));
    finish_stream();
  endtask

  // Detections well inside the frames of the numbering in effect, none
  // within 130 slots of a boundary
  task automatic inject_inside(input int unsigned frames, input int unsigned per_frame);
    for (int frame = 0; frame < frames; frame++) begin
      for (int i = 0; i < per_frame; i++) begin
        longint position;
        position = next_boundary + longint'(frame) * len_work + 130 +
            longint'($urandom_range(int'(len_work) - 261));
        if (!earlier(slot_time(position, 50), bound + time_t'(TICK_U))) begin
          inject(slot_time(position, 50 + $urandom_range(300)), $urandom_range(NUM_DATA_INPUTS - 1),
                 $urandom_range(gap_max));
        end
      end
    end
  endtask

  // Wait for the next frame start, then stop the stream
  task automatic pause_after_frame_start();
    longint unsigned frame;
    frame = frame_ref;
    while (frame_ref == frame) @(posedge clk);
    pause();
  endtask

  // Slips decided a few cycles after a frame start that the watermark
  // placed, with no detection near the frame edges: the frame in progress
  // runs on under the old numbering, repeating its last slot, and the new
  // numbering starts at the first boundary after the stream
  task automatic test_slip_mark();
    longint expected_at;
    rate_pm = 0;
    double_pm = 0;
    throttle_pm = 0;
    gap_max = 20;
    bring_up(15, 256, 0, 0, 0, 4094, 30);
    wait_cycles(40);
    inject_inside(16, 30);
    wait_cycles(frame_cycles(1.2));

    // +2 from frame sync, +1 from the registers
    for (int step = 2; step >= 1; step--) begin
      pause_after_frame_start();
      expected_at = frame_begin + len_work + step;
      arm(int'(modulo(offset_ref + step, len_work)), step == 2);
      if (realign_boundary != expected_at) begin
        fail($sformatf("slip +%0d armed at %0d, not %0d", step, realign_boundary, expected_at));
      end
      resume();
      wait_cycles(frame_cycles(1.5));
    end

    // A detection of the new frame before the decision changes nothing
    pause_after_frame_start();
    inject(slot_time(frame_begin + 140, 100), 3, 10);
    resume();
    wait_cycles(30);
    pause();
    expected_at = frame_begin + len_work + 2;
    arm(int'(modulo(offset_ref + 2, len_work)), 1'b1);
    if (realign_boundary != expected_at) fail("slip after a detection armed elsewhere");
    resume();
    wait_cycles(frame_cycles(1.5));

    // -1 still ends the frame one slot short
    pause_after_frame_start();
    expected_at = frame_begin + len_work - 1;
    arm(int'(modulo(offset_ref - 1, len_work)), 1'b1);
    if (realign_boundary != expected_at) fail("slip -1 armed elsewhere");
    resume();
    wait_cycles(frame_cycles(1.5));

    // While RUN = 0 the offset takes effect at once, from the same point
    pause_after_frame_start();
    set_run(1'b0);
    expected_at = frame_begin + len_work + 1;
    arm(int'(modulo(offset_ref + 1, len_work)), 1'b0);
    if (next_boundary != expected_at) fail("offset applied elsewhere");
    wait_cycles(8);
    set_run(1'b1);
    resume();
    inject_inside(4, 30);
    wait_cycles(frame_cycles(2.5));
    finish_stream();
    if (realigns_seen != 4) fail($sformatf("%0d realignments, expected 4", realigns_seen));
  endtask

  // Offsets armed again and again, each for the point the stream has just
  // passed, hold one frame over many frame lengths
  task automatic test_hold_chain();
    longint unsigned frame;
    rate_pm = 300;
    double_pm = 300;
    throttle_pm = 50;
    bring_up(0, 64, 0, 0, 20, 0, 30);
    wait_cycles(frame_cycles(2.5));
    frame = frame_ref;
    for (int round = 0; round < 8; round++) begin
      pause();
      arm(int'(modulo(stream_position(1'b1) - slot_zero, len_work)), 1'(round % 2));
      resume();
      wait_cycles(frame_cycles(0.8));
    end
    if (frame_ref != frame) fail("a frame start came while offsets were armed");
    wait_cycles(frame_cycles(2.0));
    finish_stream();
    if (realigns_seen != 1) fail($sformatf("%0d realignments, expected 1", realigns_seen));
  endtask

  // RUN = 0, then one or two LEN writes 30 cycles later, left paused
  task automatic stop_and_write(input int unsigned len_first, input int unsigned len_second);
    pause();
    set_run(1'b0);
    resume();
    wait_cycles(30);
    pause();
    write_config(len_first, 100, 0, 0, 20);
    if (len_second != len_first) begin
      wait_cycles(3);
      write_config(len_second, 100, 0, 0, 20);
    end
  endtask

  // Stop about 350 slots into a frame, or half-way into a short one, take
  // a LEN 30 cycles later and run again 30 cycles after that
  task automatic stop_and_take(input int unsigned len_first, input int unsigned len_second);
    longint unsigned frame;
    frame = frame_ref;
    while (frame_ref == frame) @(posedge clk);
    wait_cycles(frame_cycles(real'(len_work < 700 ? len_work / 2 : 350) / real'(len_work)));
    stop_and_write(len_first, len_second);
    resume();
    wait_cycles(30);
    pause();
    set_run(1'b1);
    resume();
    wait_cycles(500);
  endtask

  // A written LEN or an armed offset while running, taken at a frame start
  task automatic take_running(input int unsigned len_m1, input int offset_value);
    pause();
    if (offset_value >= 0) begin
      arm(offset_value, 1'($urandom_range(1)));
    end else begin
      write_config(len_m1, 100, 0, 0, 20);
    end
    resume();
    wait_cycles(400);
  endtask

  // A LEN taken while RUN = 0 with RUN back long before the next boundary
  // of the numbering in effect: shorter, longer, below the offset in
  // effect, and twice in one stop
  task automatic test_len_idle();
    rate_pm = 500;
    double_pm = 500;
    throttle_pm = 50;
    gap_max = 50;
    bring_up(7, 100, 0, 0, 20, 0, 30);
    wait_cycles(400);
    stop_and_take(0, 0);
    take_running(7, -1);
    take_running(0, 200);
    stop_and_take(1, 1);
    take_running(0, -1);
    take_running(0, 100);
    stop_and_take(7, 7);
    take_running(0, 1500);
    stop_and_take(2, 0);
    finish_stream();
    $display("FIGURE %0d records more than two frames before the boundary", far_records);
    if (far_records == 0) fail("no record lay more than two frames before the boundary");
  endtask

  // A LEN taken while RUN = 0, part-way into a frame of offset d, and RUN
  // back 30 cycles later: +len_m1 and +new_m1 give the two lengths,
  // +second_m1 a second write in the same stop, +stop the slots into the
  // frame and +arm an offset armed after the writes. Detections sit on both
  // sides of the points where s leaves 0 and where the old frame ends.
  task automatic test_len_change();
    int unsigned old_m1;
    int unsigned new_m1;
    int unsigned second_m1;
    int unsigned frame_offset;
    int unsigned stop;
    int unsigned new_offset;
    longint unsigned frame;
    longint old_boundary;
    if (!$value$plusargs("len_m1=%d", old_m1)) old_m1 = 7;
    if (!$value$plusargs("new_m1=%d", new_m1)) new_m1 = 0;
    if (!$value$plusargs("second_m1=%d", second_m1)) second_m1 = new_m1;
    if (!$value$plusargs("offset=%d", frame_offset)) frame_offset = 0;
    if (!$value$plusargs("stop=%d", stop)) stop = 350;
    rate_pm = 500;
    double_pm = 600;
    throttle_pm = 50;
    gap_max = 50;
    bring_up(old_m1, 100, 0, 0, 20, frame_offset, 30);
    repeat (2) begin
      frame = frame_ref;
      while (frame_ref == frame) @(posedge clk);
    end
    wait_cycles(frame_cycles(real'(stop) / real'(len_work)));
    stop_and_write(new_m1, second_m1);
    if ($value$plusargs("arm=%d", new_offset)) arm(new_offset, 1'b0);
    old_boundary = next_boundary;
    inject_around(old_boundary - len_work);
    inject_around(old_boundary - 250);
    inject_around(old_boundary - 100);
    inject_around(old_boundary - 1);
    inject_around(old_boundary);
    resume();
    wait_cycles(30);
    pause();
    set_run(1'b1);
    $display("FIGURE RUN rose %0d slots before the next frame start, m modulo %0d, s modulo %0d",
             boundary() - stream_position(1'b0), map_len_ref, len_work);
    resume();
    wait_cycles(frame_cycles(6.0));
    finish_stream();
    if (frame_ref < frame + 3) fail("the new LEN never took a frame");
  endtask

  task automatic test_reset();
    int unsigned reset_cycles;
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 3;
    rate_pm = 700;
    double_pm = 500;
    throttle_pm = 50;
    bring_up(1, 100, 0, 0, 30, 0, 30);
    wait_cycles(frame_cycles(3.3) + $urandom_range(50));

    // Reset with traffic in flight; the first cycle after it carries events
    len_m1_reg = 255;
    marker_reg = 1024;
    gate_start_reg = 0;
    gate_end_reg = 0;
    ap_reg = 0;
    sift_reg = random_sift();
    run_reg = 1'b1;
    apply_reset(reset_cycles);
    pilots_on = 1'b0;
    first_cycle_events();
    wait_cycles(RECIP_WAIT);
    plan_pilots(bound + time_t'(20 * TICK_U + 77));
    wait_cycles(frame_cycles(0.05) + 200);
    finish_stream();
  endtask

  task automatic test_random();
    int unsigned rounds;
    int unsigned action;
    int unsigned slip;
    logic from_sync;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 6;
    rate_pm = 300 + $urandom_range(600);
    double_pm = $urandom_range(800);
    throttle_pm = $urandom_range(200);
    gap_max = 200;
    bring_up($urandom_range(3), $urandom_range(1024), $urandom_range(4095), $urandom_range(4095),
             $urandom_range(100), 0, 20 + $urandom_range(100));
    for (int round = 0; round < rounds; round++) begin
      wait_cycles(frame_cycles(0.5 + real'($urandom_range(30)) / 10.0));
      pause();
      action = $urandom_range(3);
      from_sync = 1'($urandom_range(1));
      slip = int'(modulo(offset_ref + longint'($urandom_range(2)) - 1, len_work));
      case (action)
        0: arm($urandom_range(int'(len_work) - 1), from_sync);
        1: begin
          write_config($urandom_range(3), $urandom_range(1024), $urandom_range(4095),
                       $urandom_range(4095), $urandom_range(100));
        end
        2: arm(slip, from_sync);
        default: begin
          set_run(1'b0);
          wait_cycles(30);
          set_run(1'b1);
        end
      endcase
      resume();
    end
    wait_cycles(frame_cycles(1.5));
    finish_stream();
  endtask

  task automatic test_stress();
    rate_pm = 950;
    double_pm = 750;
    throttle_pm = 0;
    gap_max = 60;
    bring_up(0, 128, 100, 2100, 20, 37, 20);
    wait_cycles(frame_cycles(30.0));
    pause();
    arm(200, 1'b0);
    resume();
    wait_cycles(frame_cycles(10.0));
    finish_stream();
    if (holds_seen == 0) fail("the merge was never held");
  endtask

  // Reciprocal and DCO word over periods from the nominal to the extremes
  task automatic test_recip();
    longint unsigned periods[$];
    longint unsigned nominal;
    int unsigned longest;
    nominal = PERIOD_NOMINAL;
    periods.push_back(nominal);
    periods.push_back(nominal + nominal / 40000);
    periods.push_back(nominal - nominal / 40000);
    periods.push_back(64'h8000_0001);
    periods.push_back(64'h8000_0002);
    periods.push_back(64'hFFFF_FFFF);
    periods.push_back(64'hFFFF_FFFE);
    periods.push_back(64'hC000_0000);
    periods.push_back(64'hBFFF_FFFF);
    periods.push_back(64'h8000_0000);
    periods.push_back(64'h7FFF_FFFF);
    periods.push_back(64'h0000_0001);
    periods.push_back(64'h0000_0000);
    for (int i = 0; i < 40; i++) periods.push_back(64'h8000_0001 + ($urandom() & 32'h7FFF_FFFE));
    rate_pm = 0;
    throttle_pm = 0;
    bring_up(255, 1024, 0, 0, 0, 0, 1_000_000);
    pilots_on = 1'b0;
    set_run(1'b0);
    frames_modelled = 1'b0;
    pilot_limit = 1;
    longest = 0;
    foreach (periods[i]) begin
      int unsigned latency;
      restart_servo();
      dco_shift_reg = $urandom_range(31);
      @(negedge clk);
      set_period(periods[i]);
      latency = 0;
      @(negedge clk);
      while (u_servo.u_recip.busy) begin
        latency++;
        @(negedge clk);
      end
      if (latency + 1 > longest) longest = latency + 1;
      wait_cycles(4);
      plan_pilots(bound + time_t'(4 * TICK_U + $urandom_range(TICK_U - 1)));
      wait_cycles(60);
      pilots_on = 1'b0;
      if (epochs_seen == 0) fail($sformatf("no epoch for period %h", periods[i]));
      epochs_seen = 0;
    end
    $display("the longest reciprocal took %0d cycles", longest);
  endtask

  initial begin
    run_reg = 1'b0;
    len_m1_reg = 255;
    marker_reg = 1024;
    gate_start_reg = 0;
    gate_end_reg = 0;
    ap_reg = 0;
    sift_reg = sift_reset_value();
    decoy_reg = DECOY_CFG_RESET;
    config_write_reg = 1'b0;
    decoy_write_reg = 1'b0;
    dco_shift_reg = DCO_SHIFT_DEFAULT;
    set_period(PERIOD_NOMINAL);
    paused = 1'b0;
    rate_pm = 0;
    double_pm = 0;
    throttle_pm = 0;
    gap_max = 100;
    pilots_on = 1'b0;
    jitter_u = 300;
    bound = time_t'(64'h0123_4567_8000);
    watermark_out = bound;
    model_reset();
    run_ref = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "offsets";
    if (!$value$plusargs("pilot_b_pm=%d", pilot_b_pm)) pilot_b_pm = 0;
    case (test_name)
      "offsets": test_offsets();
      "realign": test_realign();
      "sparse": test_sparse();
      "config": test_config();
      "flags": test_flags();
      "first_tie": test_first_tie();
      "wrap": test_wrap();
      "nonpow2": test_nonpow2();
      "lazy": test_lazy();
      "run": test_run();
      "len_run0": test_len_run0();
      "restart": test_restart();
      "marks": test_marks();
      "restart_floor": test_restart_floor();
      "reset": test_reset();
      "slip_mark": test_slip_mark();
      "hold_chain": test_hold_chain();
      "len_idle": test_len_idle();
      "len_change": test_len_change();
      "random": test_random();
      "stress": test_stress();
      "recip": test_recip();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    if (test_name != "recip") check_end();
    if (run_falls_seen > run_falls_written || run_falls_seen + 1 < run_falls_written) begin
      fail($sformatf(
           "rec.run fell %0d times for %0d falls of RUN", run_falls_seen, run_falls_written));
    end
    $display("FIGURE run falls %0d written %0d on the record path", run_falls_written,
             run_falls_seen);
    $display("%0d records, %0d frame starts, %0d realignments, %0d merge holds in %0d cycles",
             records_seen, frame_starts_seen, realigns_seen, holds_seen, cycle);
    if (pilot_b_pm != 0) begin
      $display("%0d pilot B events on the lanes", pilot_b_sent);
      if (pilot_b_sent == 0) fail("no pilot B event reached the lanes");
    end
    $display("marks: %0d restart and %0d reconfig on frame starts, %0d lone reconfig",
             restarts_seen, reconfigs_seen, lone_seen);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d mismatches", errors);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
