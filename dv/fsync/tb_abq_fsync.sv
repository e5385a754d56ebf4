// Unit testbench of the frame sync. The bench stands in for the slot map:
// it sends frames of detection records (mapped slot, slot in frame and
// flags) with a frame start after each frame, and applies armed offsets at
// the next frame boundary. The reference model keeps its own histogram of
// the counted records, scores every tested offset straight from the
// definition over the nonzero bins, and predicts every acquisition and
// tracking decision and the verdict of every window.
module tb_abq_fsync;
  import abq_pkg::*;
  import abq_fsync_pkg::*;

  localparam int unsigned SETTLE = 8;
  localparam int unsigned BIN_MAX = 65535;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1302ps clk = !clk;

  abq_record_if rec ();
  abq_offset_if offset ();
  abq_fsync_ctl_if ctl ();
  abq_fsync_verdict_if verdict ();

  logic [PILOT_INDEX_W-1:0] len_pilots_m1;
  logic [ MARKER_LEN_W-1:0] marker_len;

  abq_frame_sync u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .rec          (rec),
      .offset       (offset),
      .ctl          (ctl),
      .verdict      (verdict),
      .len_pilots_m1(len_pilots_m1),
      .marker_len   (marker_len)
  );

  // Record fields the unit does not read: every record lies inside a run
  assign rec.covered = '1;
  assign rec.slot_class = '0;
  assign rec.restart = 1'b0;
  assign rec.reconfig = 1'b0;
  assign rec.run = 1'b1;
  assign rec.sift_cfg = SIFT_CFG_RESET;
  assign rec.decoy_cfg = DECOY_CFG_RESET;

  // Random numbers of our own, so both simulators see the same stimulus
  longint unsigned rng_state;

  function automatic int unsigned rnd32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[47:16];
  endfunction

  function automatic void rng_seed(input int unsigned seed);
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ (longint'(seed) << 20) ^ longint'(seed);
    repeat (8) void'(rnd32());
  endfunction

  function automatic real rnd_unit();
    return (real'(rnd32()) + 1.0) / 4294967296.0;
  endfunction

  // Slots to the next event of a Bernoulli process of probability p
  function automatic int unsigned geometric(input real p);
    if (p >= 1.0) return 0;
    if (p <= 0.0) return 32'h7FFF_FFFF;
    return int'($floor($ln(rnd_unit()) / $ln(1.0 - p)));
  endfunction

  // Settings
  int unsigned len;
  int unsigned cfg_len_m1;
  int unsigned cfg_marker_len;
  int unsigned cfg_accumulate;
  int unsigned cfg_frames;
  int unsigned cfg_min_peak;
  int unsigned cfg_ratio;
  int unsigned cfg_window;
  int unsigned cfg_bad;
  bit cfg_all;
  logic [MARKER_MAX-1:0] marker;

  // Source: marker position in mapped slots, hit and dark probabilities
  int unsigned true_offset;
  real signal_prob;
  real dark_prob;
  real junk_prob;
  bit dense_frame;
  bit force_burst;
  bit verbose;

  // Slot map stand-in
  int unsigned offset_in_effect;
  bit pending;
  int unsigned pending_offset;
  longint unsigned frame_number;

  // Observed pulses
  int arms[$];
  int lock_count;
  int miss_count;
  int slip_count;
  int lost_count;
  int errors;
  longint unsigned cycle;
  longint unsigned watchdog;

  // Cycles with FS_STAT.BUSY since the last restart, for the time to lock
  longint unsigned busy_cycles;

  always @(posedge clk) begin
    if (ctl.fs_busy) busy_cycles <= busy_cycles + 1;
  end

  // The register ignores the loss pulse that leaves as ENABLE rises
  logic enable_seen;
  logic drop_counted;

  assign drop_counted = ctl.fs_hist_drop_pulse && !(ctl.fs_enable && !enable_seen);

  always @(posedge clk) begin
    enable_seen <= rst_n && ctl.fs_enable;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog) begin
      $fatal(1, "watchdog: test ran past %0d cycles", watchdog);
    end
    if (rst_n) begin
      if (offset.arm) begin
        arms.push_back(int'(offset.offset));
        pending <= 1'b1;
        pending_offset <= offset.offset;
      end
      if (ctl.fs_lock_pulse) lock_count++;
      if (ctl.fs_miss_pulse) miss_count++;
      if (ctl.fs_slip_pulse) slip_count++;
      if (drop_counted) lost_count++;
    end
  end

  // DUT window results
  typedef enum int {
    JUDGE_GOOD,
    JUDGE_BAD,
    JUDGE_MINUS,
    JUDGE_PLUS
  } judge_e;

  judge_e dut_judges[$];

  always @(posedge clk) begin
    if (rst_n && u_dut.u_track.window_done) begin
      dut_judges.push_back(
          u_dut.u_track.window_slip ? (u_dut.u_track.window_minus ? JUDGE_MINUS
                                                       : JUDGE_PLUS)
                           : u_dut.u_track.window_bad ? JUDGE_BAD : JUDGE_GOOD);
    end
  end

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  // Verdicts on the port. Each must come exactly VERDICT_LATENCY cycles
  // after the frame start that closes its window and only after a cycle
  // with LOCKED set.
  localparam int unsigned VERDICT_LATENCY = 6;

  typedef struct {
    fsync_verdict_e kind;
    logic [FRAME_W-1:0] first;
    logic [FRAME_W-1:0] next;
  } verdict_t;

  verdict_t dut_verdicts[$];
  verdict_t expected_verdicts[$];
  longint unsigned start_cycles[logic [FRAME_W-1:0]];
  logic locked_before;
  int verdicts_checked[fsync_verdict_e];

  always @(posedge clk) begin
    if (rst_n && rec.frame_start && rec.valid[0]) begin
      start_cycles[rec.word[0][FRAME_W-1:0]] = cycle;
    end
    if (rst_n && verdict.valid) begin
      dut_verdicts.push_back('{kind: verdict.verdict, first: verdict.first, next: verdict.next});
      if (!start_cycles.exists(verdict.next)) begin
        fail($sformatf("verdict for frame %0d, which never started", verdict.next));
      end else if (cycle - start_cycles[verdict.next] != VERDICT_LATENCY) begin
        fail($sformatf("verdict %0d cycles after the frame start of frame %0d, not %0d",
                       cycle - start_cycles[verdict.next], verdict.next, VERDICT_LATENCY));
      end
      if (!locked_before) fail($sformatf("verdict %s while not locked", verdict.verdict.name()));
    end
    locked_before <= rst_n && ctl.fs_locked;
  end

  // Reference model
  int unsigned hist[];
  bit model_accumulate;
  bit model_track;
  int model_frames_since_clear;
  longint model_zero;
  longint model_minus;
  longint model_plus;
  longint model_minus2;
  longint model_plus2;
  longint model_hits;
  int model_window_frames;
  int model_bad_run;
  logic [FRAME_W-1:0] model_window_first;

  function automatic int weight(input longint j);
    if (j < 0 || j >= cfg_marker_len) return 0;
    return marker[j] ? 1 : -1;
  endfunction

  function automatic void model_clear();
    hist = new[len];
    foreach (hist[i]) hist[i] = 0;
  endfunction

  function automatic bit adjacent(input int unsigned a, input int unsigned b);
    return (a + 1) % len == b || (b + 1) % len == a;
  endfunction

  // Scores of every tested offset, from the nonzero bins
  function automatic void model_scores(ref longint scores[], ref int unsigned offsets[]);
    int unsigned count;
    count   = cfg_all ? len : len / 256;
    scores  = new[count];
    offsets = new[count];
    for (int unsigned i = 0; i < count; i++) begin
      scores[i]  = 0;
      offsets[i] = cfg_all ? i : 256 * i;
    end
    for (int unsigned bin = 0; bin < len; bin++) begin
      if (hist[bin] != 0) begin
        for (int unsigned j = 0; j < cfg_marker_len; j++) begin
          int unsigned d;
          d = (bin + len - (j % len)) % len;
          if (cfg_all) begin
            scores[d] += longint'(hist[bin]) * weight(j);
          end else if (d % 256 == 0) begin
            scores[d/256] += longint'(hist[bin]) * weight(j);
          end
        end
      end
    end
  endfunction

  typedef struct {
    bit pass;
    int unsigned offset;
    longint peak;
    longint second;
  } decision_t;

  function automatic decision_t model_decide();
    longint scores[];
    int unsigned offsets[];
    decision_t decision;
    int best;
    model_scores(scores, offsets);
    best = 0;
    foreach (scores[i]) if (scores[i] > scores[best]) best = i;
    decision.offset = offsets[best];
    decision.peak   = scores[best];
    decision.second = 0;
    foreach (scores[i]) begin
      if (i != best && !adjacent(offsets[i], offsets[best]) && scores[i] > decision.second) begin
        decision.second = scores[i];
      end
    end
    decision.pass = decision.peak >= cfg_min_peak
        && decision.peak * 16 >= longint'(cfg_ratio) * decision.second;
    return decision;
  endfunction

  // Stimulus
  task automatic drive_idle(input int cycles);
    repeat (cycles) begin
      @(posedge clk);
      rec.valid <= '0;
      rec.frame_start <= 1'b0;
      offset.applied <= 1'b0;
    end
  endtask

  task automatic send_frame_start();
    @(posedge clk);
    rec.valid <= 2'b11;
    rec.frame_start <= 1'b1;
    frame_number++;
    rec.word[0] <= pack_frame_first(1'b0, 1'b0, FRAME_W'(frame_number));
    rec.word[1] <= pack_frame_second(SERVO_OPEN_LOOP, '0, '0);
    rec.mapped_slot <= '0;
    offset.applied <= 1'b0;
  endtask

  // Counted records are in gate, not unlocked, inputs 0 to 7; junk is not
  function automatic record_t make_record(input int unsigned slot, input int unsigned kind);
    record_flags_t flags;
    input_id_t input_id;
    flags = '{
        in_gate: 1'b1,
        in_marker: slot < cfg_marker_len,
        afterpulse: rnd32() % 8 == 0,
        unlocked: 1'b0
    };
    input_id = input_id_t'(rnd32() % NUM_DATA_INPUTS);
    if (kind == 1) flags.in_gate = 1'b0;
    if (kind == 2) flags.unlocked = 1'b1;
    return pack_detection(
        input_id, flags, PHASE_W'(rnd32()), SLOT_W'(slot), FRAME_W'(frame_number)
    );
  endfunction

  // One frame of records in slot order; kind in the low two bits
  task automatic send_records(input bit counted_acq, input bit counted_track, input bit burst);
    longint entries[$];
    int unsigned position;
    burst |= force_burst;
    // Signal hits on marker ones
    position = geometric(signal_prob);
    for (int unsigned j = 0; j < cfg_marker_len; j++) begin
      if (marker[j]) begin
        if (position == 0) begin
          entries.push_back(longint'((true_offset + j) % len) << 2);
          position = geometric(signal_prob);
        end else begin
          position--;
        end
      end
    end
    // One count in every word of the histogram
    if (dense_frame) begin
      for (int unsigned word = 0; word < len / BINS; word++) begin
        entries.push_back(longint'(BINS * word + rnd32() % BINS) << 2);
      end
    end
    // Dark counts and junk
    if (dark_prob > 0.0) begin
      position = geometric(dark_prob);
      while (position < len) begin
        entries.push_back(longint'(position) << 2);
        position += 1 + geometric(dark_prob);
      end
    end
    if (junk_prob > 0.0) begin
      position = geometric(junk_prob);
      while (position < len) begin
        entries.push_back((longint'(position) << 2) | (1 + rnd32() % 2));
        position += 1 + geometric(junk_prob);
      end
    end
    // Order by slot in frame
    foreach (entries[i]) begin
      longint mapped;
      mapped = entries[i] >> 2;
      entries[i] = (longint'((mapped + len - offset_in_effect) % len) << 20)
                 | (mapped << 2) | (entries[i] & 3);
    end
    entries.sort();
    while (entries.size() > 0) begin
      // Whole vectors are assigned: an indexed nonblocking write with a
      // loop variable is not taken alike by every simulator
      int lanes;
      logic [LANES-1:0] valid;
      record_t [LANES-1:0] words;
      logic [LANES-1:0][SLOT_W-1:0] slots;
      lanes = (entries.size() > 1 && (burst || rnd32() % 2 == 0)) ? 2 : 1;
      valid = '0;
      words = '0;
      slots = '0;
      for (int lane = 0; lane < lanes; lane++) begin
        longint entry;
        int unsigned mapped, slot, kind;
        entry = entries.pop_front();
        slot = entry >> 20;
        mapped = (entry >> 2) & 32'h3FFFF;
        kind = entry & 3;
        valid[lane] = 1'b1;
        words[lane] = make_record(slot, kind);
        slots[lane] = SLOT_W'(mapped);
        if (kind == 0) begin
          if (counted_acq && hist[mapped] < BIN_MAX) hist[mapped]++;
          if (counted_track) begin
            model_zero += weight(slot);
            model_minus += weight(longint'(slot) + 1);
            model_plus += weight(longint'(slot) - 1);
            model_minus2 += weight(longint'(slot) + 2);
            model_plus2 += weight(longint'(slot) - 2);
            if (slot < cfg_marker_len) model_hits++;
          end
        end
      end
      @(posedge clk);
      rec.frame_start <= 1'b0;
      offset.applied <= 1'b0;
      rec.valid <= valid;
      rec.word <= words;
      rec.mapped_slot <= slots;
      if (!burst && rnd32() % 4 == 0) drive_idle(1);
    end
  endtask

  task automatic wait_busy_done();
    drive_idle(SETTLE);
    while (ctl.fs_busy) drive_idle(1);
    drive_idle(2);
  endtask

  // Apply an armed offset at the end of a frame, before its frame start
  task automatic apply_pending();
    if (pending) begin
      @(posedge clk);
      rec.valid <= '0;
      rec.frame_start <= 1'b0;
      offset.applied <= 1'b1;
      offset_in_effect = pending_offset;
      offset.offset_active <= SLOT_W'(pending_offset);
      pending <= 1'b0;
      drive_idle(1);
    end
  endtask

  // Acquisition from a fresh clear: returns 1 on lock, 0 on a miss
  int unsigned lock_frames;
  longint unsigned lock_busy_cycles;
  decision_t last_decision;

  task automatic acquire(output bit locked_ok, input bit check_model);
    decision_t decision;
    int locks_before;
    int misses_before;
    wait_busy_done();
    model_clear();
    model_frames_since_clear = 0;
    forever begin
      for (int unsigned frame = 0; frame < cfg_accumulate; frame++) begin
        send_records(1'b1, 1'b0, frame % 2 == 0);
        send_frame_start();
        model_frames_since_clear++;
      end
      locks_before = lock_count;
      misses_before = miss_count;
      decision = model_decide();
      last_decision = decision;
      if (verbose) begin
        $display("scan: peak %0d at %0d, second %0d, pass %0d", decision.peak, decision.offset,
                 decision.second, decision.pass);
      end
      // Records during the scan are not counted
      send_records(1'b0, 1'b0, 1'b0);
      wait_busy_done();
      if (check_model) begin
        if (u_dut.ctl.fs_peak_offset != decision.offset) begin
          fail($sformatf(
               "peak offset %0d, model %0d (score %0d)",
               ctl.fs_peak_offset,
               decision.offset,
               decision.peak
               ));
        end
        if (ctl.fs_peak_count != (decision.peak < 0 ? 0 : decision.peak > 65535 ? 65535
                                  : decision.peak)) begin
          fail($sformatf("peak count %0d, model %0d", ctl.fs_peak_count, decision.peak));
        end
        if ((lock_count != locks_before) != decision.pass) begin
          fail($sformatf(
               "lock %0d, model pass %0d (peak %0d second %0d)",
               lock_count - locks_before,
               decision.pass,
               decision.peak,
               decision.second
               ));
        end
      end
      if (lock_count != locks_before) begin
        locked_ok = 1'b1;
        lock_frames = model_frames_since_clear;
        lock_busy_cycles = busy_cycles;
        if (!ctl.fs_locked) fail("lock pulse without LOCKED");
        if (arms.size() == 0 || arms[$] != ctl.fs_peak_offset) fail("lock without an armed offset");
        return;
      end
      if (miss_count != misses_before) begin
        if (check_model && model_frames_since_clear < cfg_frames) begin
          fail($sformatf(
               "miss after %0d frames, FRAMES is %0d", model_frames_since_clear, cfg_frames));
        end
        locked_ok = 1'b0;
        return;
      end
      if (check_model && model_frames_since_clear >= cfg_frames) begin
        fail($sformatf("no miss after %0d frames", model_frames_since_clear));
      end
      // The last scan starts by frame FRAMES + ACCUMULATE - 1, so stop here
      // rather than wait for the watchdog
      if (model_frames_since_clear >= cfg_frames + cfg_accumulate) begin
        $fatal(1, "acquisition undecided after %0d frames", model_frames_since_clear);
      end
    end
  endtask

  // Tracking: frames with the model following the window rule
  typedef enum int {
    TRACK_APPLY,
    TRACK_ALIGN,
    TRACK_RUN
  } track_state_e;

  // A lead is clear at 4 counts and at least 2 sqrt(H)
  localparam int TRACK_LEAD_MIN = 4;

  function automatic bit clear_lead(input longint lead);
    return lead >= TRACK_LEAD_MIN && lead * lead >= 4 * model_hits;
  endfunction

  function automatic longint larger(input longint a, input longint b);
    return a > b ? a : b;
  endfunction

  function automatic void model_window_clear();
    model_window_frames = 0;
    model_zero = 0;
    model_minus = 0;
    model_plus = 0;
    model_minus2 = 0;
    model_plus2 = 0;
    model_hits = 0;
  endfunction

  track_state_e track_state;
  judge_e expected_judges[$];
  // Windows that the scaled rule alone would have slipped, and runs of BAD
  // bad windows, for the tracking figure
  int scaled_rule_slips;
  int bad_windows_seen;
  int bad_runs_seen;
  // Windows closed since the start, for the time to a correction
  int model_windows;

  task automatic track_frames(input int frames);
    repeat (frames) begin
      int arms_before;
      int expected_arm;
      send_records(1'b0, track_state == TRACK_RUN, 1'b0);
      if (pending && track_state == TRACK_APPLY) track_state = TRACK_ALIGN;
      apply_pending();
      arms_before = arms.size();
      expected_arm = -1;
      send_frame_start();
      if (track_state == TRACK_ALIGN) begin
        track_state = TRACK_RUN;
        model_window_clear();
        model_window_first = FRAME_W'(frame_number);
      end else if (track_state == TRACK_RUN) begin
        model_window_frames++;
        if (model_window_frames == (cfg_window == 0 ? 1 : cfg_window)) begin
          longint threshold;
          longint scale;
          longint best_minus, best_plus;
          bit minus_wins, plus_wins;
          int step;
          judge_e judge;
          scale = cfg_accumulate == 0 ? 1 : cfg_accumulate;
          threshold = longint'(cfg_min_peak) * (cfg_window == 0 ? 1 : cfg_window);
          best_minus = larger(model_minus, model_minus2);
          best_plus = larger(model_plus, model_plus2);
          minus_wins = clear_lead(best_minus - larger(model_zero, best_plus))
              && (best_minus - model_zero) * scale >= threshold;
          plus_wins = clear_lead(best_plus - larger(model_zero, best_minus))
              && (best_plus - model_zero) * scale >= threshold;
          if ((model_minus > model_zero && (model_minus - model_zero) * scale >= threshold)
              || (model_plus > model_zero && (model_plus - model_zero) * scale >= threshold)) begin
            scaled_rule_slips++;
          end
          step = 0;
          if (minus_wins) begin
            judge = JUDGE_MINUS;
            step  = clear_lead(model_minus2 - model_minus) ? -2 : -1;
          end else if (plus_wins) begin
            judge = JUDGE_PLUS;
            step  = clear_lead(model_plus2 - model_plus) ? 2 : 1;
          end else if (model_zero * scale < threshold) judge = JUDGE_BAD;
          else judge = JUDGE_GOOD;
          if (step != 0) expected_arm = int'((offset_in_effect + len + step) % len);
          expected_judges.push_back(judge);
          expected_verdicts.push_back('{
              kind: judge == JUDGE_GOOD ? VERDICT_GOOD : judge == JUDGE_BAD ? VERDICT_BAD
                  : VERDICT_SLIP,
              first: model_window_first,
              next: FRAME_W'(frame_number)
          });
          model_window_first = FRAME_W'(frame_number);
          model_windows++;
          if (verbose && judge != JUDGE_GOOD) begin
            $display(
                "window: %s%0s sums %0d %0d %0d %0d %0d hits %0d, offset %0d, marker at %0d",
                judge.name(), step == 2 || step == -2 ? "2" : "", model_minus2, model_minus,
                model_zero, model_plus, model_plus2, model_hits, offset_in_effect, true_offset);
          end
          model_window_clear();
          if (judge == JUDGE_MINUS || judge == JUDGE_PLUS) begin
            track_state   = TRACK_APPLY;
            model_bad_run = 0;
          end else if (judge == JUDGE_BAD) begin
            model_bad_run++;
            bad_windows_seen++;
            if (model_bad_run % 3 == 0) bad_runs_seen++;
          end else begin
            model_bad_run = 0;
          end
        end
      end
      drive_idle(SETTLE);
      if (expected_arm >= 0 && arms.size() == arms_before + 1 && arms[$] != expected_arm) begin
        fail($sformatf("slip armed %0d, model %0d", arms[$], expected_arm));
      end
      if (model_bad_run == (cfg_bad == 0 ? 1 : cfg_bad)) begin
        return;
      end
    end
  endtask

  task automatic check_judges();
    while (expected_judges.size() > 0 || dut_judges.size() > 0) begin
      if (expected_judges.size() == 0) begin
        fail($sformatf("unexpected window result %s", dut_judges.pop_front().name()));
      end else if (dut_judges.size() == 0) begin
        fail($sformatf("missing window result %s", expected_judges.pop_front().name()));
      end else begin
        judge_e want, got;
        want = expected_judges.pop_front();
        got  = dut_judges.pop_front();
        if (want != got) fail($sformatf("window result %s, model %s", got.name(), want.name()));
      end
    end
    while (expected_verdicts.size() > 0 || dut_verdicts.size() > 0) begin
      if (expected_verdicts.size() == 0) begin
        verdict_t got;
        got = dut_verdicts.pop_front();
        fail($sformatf("unexpected verdict %s for frames %0d to %0d", got.kind.name(), got.first,
                       got.next));
      end else if (dut_verdicts.size() == 0) begin
        verdict_t want;
        want = expected_verdicts.pop_front();
        fail($sformatf("missing verdict %s for frames %0d to %0d", want.kind.name(), want.first,
                       want.next));
      end else begin
        verdict_t want, got;
        want = expected_verdicts.pop_front();
        got  = dut_verdicts.pop_front();
        if (want != got) begin
          fail($sformatf("verdict %s for frames %0d to %0d, model %s for %0d to %0d",
                         got.kind.name(), got.first, got.next, want.kind.name(), want.first,
                         want.next));
        end else if (verdicts_checked.exists(want.kind)) begin
          verdicts_checked[want.kind]++;
        end else begin
          verdicts_checked[want.kind] = 1;
        end
      end
    end
  endtask

  // Configuration
  task automatic configure(input int unsigned len_m1, input int unsigned length, input bit all);
    cfg_len_m1 = len_m1;
    len = 256 * (len_m1 + 1);
    cfg_marker_len = length;
    cfg_all = all;
    len_pilots_m1 <= PILOT_INDEX_W'(len_m1);
    marker_len <= MARKER_LEN_W'(length);
    ctl.fs_all_offsets <= all;
    ctl.fs_frames <= 8'(cfg_frames);
    ctl.fs_accumulate <= 8'(cfg_accumulate);
    ctl.fs_min_peak <= 16'(cfg_min_peak);
    ctl.fs_ratio <= 8'(cfg_ratio);
    ctl.fs_track_window <= 8'(cfg_window);
    ctl.fs_track_bad <= 8'(cfg_bad);
    ctl.marker <= marker;
    model_clear();
  endtask

  task automatic random_marker();
    for (int word = 0; word < MARKER_MAX / 32; word++) marker[32*word+:32] = rnd32();
  endtask

  // Random runs of four: offsets next to the peak score three quarters of
  // it, and offsets two away half of it
  task automatic block_marker();
    for (int block = 0; block < MARKER_MAX / 4; block++) marker[4*block+:4] = {4{rnd32() % 2 == 0}};
  endtask

  task automatic enable(input bit on);
    @(posedge clk);
    ctl.fs_enable <= on;
    rec.valid <= '0;
    rec.frame_start <= 1'b0;
  endtask

  task automatic restart();
    enable(1'b0);
    drive_idle(2);
    busy_cycles = 0;
    enable(1'b1);
    track_state = TRACK_APPLY;
    expected_judges.delete();
    dut_judges.delete();
    expected_verdicts.delete();
    dut_verdicts.delete();
    model_bad_run = 0;
  endtask

  task automatic expect_lock(input int unsigned want);
    bit locked_ok;
    acquire(locked_ok, 1'b1);
    if (!locked_ok) fail("no lock");
    else if (ctl.fs_peak_offset != want) begin
      fail($sformatf("locked at %0d, marker at %0d", ctl.fs_peak_offset, want));
    end
  endtask

  // Tests
  string test_name;
  int unsigned seed;

  task automatic test_acquire(input int unsigned len_m1, input bit all, input int unsigned length);
    configure(len_m1, length, all);
    true_offset = all ? rnd32() % len : 256 * (rnd32() % (len / 256));
    if ($value$plusargs("offset=%d", true_offset)) true_offset %= len;
    restart();
    expect_lock(true_offset);
    track_frames(3 * cfg_window + 2);
    check_judges();
    if (slip_count != 0) fail("slip without a slip");
    if (!ctl.fs_locked) fail("lock lost");
  endtask

  // Each step moves the marker by one slot. The frame after the window that
  // decides a slip is still mapped at the old offset, and it must not count
  // towards the next window, so every step gives exactly one slip.
  task automatic test_slip(input int direction, input int unsigned steps);
    int unsigned previous;
    int unsigned window_frames;
    window_frames = cfg_window == 0 ? 1 : cfg_window;
    configure(15, 1024, 1'b0);
    true_offset = 256 * (1 + rnd32() % 14);
    restart();
    expect_lock(true_offset);
    track_frames(window_frames + 2);
    for (int unsigned step = 0; step < steps; step++) begin
      int arms_before;
      arms_before = arms.size();
      previous = true_offset;
      true_offset = (true_offset + len + direction) % len;
      track_frames(3 * window_frames + 2);
      check_judges();
      if (slip_count != step + 1) begin
        fail($sformatf("%0d slips after step %0d, expected %0d", slip_count, step + 1, step + 1));
      end
      if (arms.size() != arms_before + 1) begin
        fail($sformatf("%0d offsets armed in step %0d", arms.size() - arms_before, step + 1));
      end
      if (offset_in_effect != true_offset) begin
        fail($sformatf(
             "offset %0d after the slip, marker at %0d (was %0d)",
             offset_in_effect,
             true_offset,
             previous
             ));
      end
    end
    if (!ctl.fs_locked) fail("lock lost after the slip");
  endtask

  // Slips across the frame boundary: from 0 down to LEN - 1, then back up
  task automatic test_slip_wrap();
    configure(15, 1024, 1'b0);
    true_offset = 0;
    restart();
    expect_lock(0);
    track_frames(cfg_window + 2);
    true_offset = len - 1;
    track_frames(3 * cfg_window + 2);
    if (slip_count != 1 || offset_in_effect != len - 1) begin
      fail($sformatf("%0d slips, offset %0d after the slip down", slip_count, offset_in_effect));
    end
    true_offset = 0;
    track_frames(3 * cfg_window + 2);
    check_judges();
    if (slip_count != 2 || offset_in_effect != 0) begin
      fail($sformatf("%0d slips, offset %0d after the slip up", slip_count, offset_in_effect));
    end
    if (!ctl.fs_locked) fail("lock lost after the slips");
  endtask

  task automatic test_lost();
    configure(15, 1024, 1'b0);
    true_offset = 256 * (rnd32() % 16);
    restart();
    expect_lock(true_offset);
    track_frames(cfg_window + 2);
    signal_prob = 0.0;
    dark_prob   = 0.0;
    track_frames(cfg_window * (cfg_bad + 2) + 4);
    check_judges();
    if (ctl.fs_locked) fail("lock held after BAD bad windows");
    if (!ctl.fs_busy) fail("no new acquisition after the lock was lost");
    if ($test$plusargs("relock")) begin
      // The light comes back with the marker elsewhere, and the new
      // acquisition must find it and track from its realignment frame
      signal_prob = 0.05;
      dark_prob = 0.0005;
      true_offset = (true_offset + 256 * 5) % len;
      track_state = TRACK_APPLY;
      model_bad_run = 0;
      expect_lock(true_offset);
      track_frames(2 * cfg_window + 2);
      check_judges();
      if (offset_in_effect != true_offset) fail($sformatf("offset %0d in effect", offset_in_effect));
      if (!ctl.fs_locked) fail("lock lost after the reacquisition");
    end
  endtask

  task automatic test_noise();
    bit locked_ok;
    cfg_min_peak = 24;
    configure(15, 1024, cfg_all);
    signal_prob = 0.0;
    dark_prob   = 0.002;
    true_offset = 0;
    restart();
    for (int round = 0; round < 2; round++) begin
      acquire(locked_ok, 1'b1);
      if (locked_ok) fail("locked on noise");
      if (miss_count != round + 1) fail($sformatf("%0d misses after round %0d", miss_count, round));
    end
  endtask

  // The previous lock left d = 513 in effect and the marker is at 1,536:
  // mapped slots must find 1,536 whatever the offset in effect
  task automatic test_relock();
    configure(15, 1024, 1'b0);
    offset_in_effect = 513;
    offset.offset_active <= SLOT_W'(513);
    true_offset = 1536;
    restart();
    expect_lock(1536);
    track_frames(2 * cfg_window + 2);
    check_judges();
    if (offset_in_effect != 1536) fail($sformatf("offset %0d in effect", offset_in_effect));
  endtask

  task automatic test_reset();
    bit locked_ok;
    int unsigned reset_cycles;
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 4;
    configure(15, 1024, 1'b0);
    true_offset = 256 * (rnd32() % 16);
    restart();
    wait_busy_done();
    for (int unsigned frame = 0; frame < cfg_accumulate; frame++) begin
      send_records(1'b1, 1'b0, 1'b1);
      send_frame_start();
    end
    // A sparse scan lasts a few dozen cycles here, so catch it in the act
    for (int wait_cycles = 0; wait_cycles < 1000 && !u_dut.u_corr.busy; wait_cycles++) begin
      drive_idle(1);
    end
    drive_idle(1 + rnd32() % 8);
    if (!u_dut.u_corr.busy) fail("not scanning at the reset");
    @(posedge clk);
    rst_n <= 1'b0;
    drive_idle(reset_cycles - 1);
    if (reset_cycles > 1 && (ctl.fs_locked || ctl.fs_busy || offset.arm)) begin
      fail("status not cleared by reset");
    end
    // A record in the first cycle after reset is not counted
    @(posedge clk);
    rst_n <= 1'b1;
    rec.valid <= 2'b01;
    rec.word[0] <= make_record(0, 0);
    rec.mapped_slot[0] <= SLOT_W'(true_offset);
    arms.delete();
    lock_count = 0;
    expect_lock(true_offset);
  endtask

  // Figure of merit: seeded acquisitions at full length in sparse light, each
  // counted only when it locks on the right offset within 64 frames. The
  // frames are sent back to back, so the time to lock is the frames
  // accumulated plus the busy cycles (clear and scans) in whole frames of
  // 65,536 slots at 2.5 GHz.
  localparam int unsigned FIGURE_FRAMES = 64;
  localparam int unsigned FRAME_CYCLES = 10_067;
  // Busy frames budgeted per acquisition: a sparse all-offsets scan takes
  // 16 cycles per base word, 65,536 in all, and a pilot-aligned one a few
  // hundred cycles
  localparam int unsigned SCAN_FRAMES_PILOT = 1;
  localparam int unsigned SCAN_FRAMES_ALL = 7;

  task automatic test_figure(input int unsigned runs, input bit noise);
    int found, false_locks, late;
    int unsigned peak_max;
    int unsigned second_permille_max;
    longint unsigned busy_max;
    string misses;
    string mode;
    found = 0;
    false_locks = 0;
    late = 0;
    busy_max = 0;
    peak_max = 0;
    second_permille_max = 0;
    misses = "";
    for (int unsigned run = 0; run < runs; run++) begin
      bit locked_ok;
      int unsigned frames_used;
      rng_seed(seed * 1000 + run);
      random_marker();
      configure(255, 1024, cfg_all);
      signal_prob = noise ? 0.0 : 0.001;
      dark_prob = 1.0e-5;
      junk_prob = 0.0;
      true_offset = cfg_all ? rnd32() % len : 256 * (rnd32() % 256);
      restart();
      acquire(locked_ok, 1'b1);
      frames_used = lock_frames + int'((lock_busy_cycles + FRAME_CYCLES - 1) / FRAME_CYCLES);
      if (locked_ok && lock_busy_cycles > busy_max) busy_max = lock_busy_cycles;
      if (!locked_ok && busy_cycles > busy_max) busy_max = busy_cycles;
      if (ctl.fs_peak_count > peak_max) peak_max = ctl.fs_peak_count;
      if (last_decision.peak > 0
          && 1000 * last_decision.second / last_decision.peak > second_permille_max) begin
        second_permille_max = int'(1000 * last_decision.second / last_decision.peak);
      end
      if (locked_ok && ctl.fs_peak_offset == true_offset && !noise
          && frames_used <= FIGURE_FRAMES) begin
        found++;
      end else if (locked_ok && ctl.fs_peak_offset == true_offset && !noise) begin
        late++;
        misses = {
          misses,
          $sformatf(
              " seed=%0d:late_lock_after_%0d_frames_%0d_busy_cycles",
              seed * 1000 + run,
              lock_frames,
              lock_busy_cycles
          )
        };
      end else if (locked_ok) begin
        false_locks++;
        misses = {
          misses,
          $sformatf(
              " seed=%0d:false_lock_at_%0d_marker_%0d",
              seed * 1000 + run,
              ctl.fs_peak_offset,
              true_offset
          )
        };
      end else if (!noise) begin
        misses = {
          misses,
          $sformatf(
              " seed=%0d:miss_peak_%0d_at_%0d",
              seed * 1000 + run,
              ctl.fs_peak_count,
              ctl.fs_peak_offset
          )
        };
      end
    end
    mode = cfg_all ? "all_offsets" : "pilot_aligned";
    if (noise) begin
      $display("FIGURE fsync_%0s_noise runs=%0d false=%0d peak_max=%0d busy_max=%0d", mode, runs,
               false_locks, peak_max, busy_max);
      if (false_locks != 0) fail("lock on noise");
    end else begin
      $display(
          "FIGURE fsync_%0s found=%0d/%0d false=%0d late=%0d busy_max=%0d second_permille_max=%0d",
          mode, found, runs, false_locks, late, busy_max, second_permille_max);
      $display("FIGURE misses:%s", misses.len() == 0 ? " none" : misses);
      if (!$test$plusargs("report_only") && (found * 100 < 98 * runs || false_locks != 0)) begin
        fail("figure below 98 of 100 or a false lock");
      end
    end
  endtask


  // Dense histogram at the figure settings. One count in every word gives
  // the longest scan of the mode, and frame starts keep coming at the figure
  // pacing, so the FRAMES-th one arrives in mid-scan. The scan runs to its
  // end and its test decides: a pass locks and a failure is the miss.
  task automatic test_dense(input bit noise);
    decision_t decision;
    int locks_before;
    int misses_before;
    int unsigned frames_sent;
    int unsigned since_frame;
    longint unsigned scan_begin;
    longint unsigned scan_cycles;
    longint unsigned expected_cycles;
    bit scan_seen_end;
    bit busy_at_limit;
    configure(255, 1024, cfg_all);
    true_offset = cfg_all ? rnd32() % len : 256 * (rnd32() % 256);
    signal_prob = noise ? 0.0 : 0.01;
    dark_prob = 1.0e-5;
    junk_prob = 0.0;
    restart();
    wait_busy_done();
    model_clear();
    locks_before = lock_count;
    misses_before = miss_count;
    frames_sent = 0;
    for (int unsigned frame = 0; frame < cfg_accumulate; frame++) begin
      dense_frame = frame == 0;
      send_records(1'b1, 1'b0, 1'b1);
      send_frame_start();
      frames_sent++;
    end
    dense_frame = 1'b0;
    decision = model_decide();
    since_frame = 0;
    while (!u_dut.u_corr.busy) begin
      drive_idle(1);
      since_frame++;
    end
    scan_begin = cycle;
    scan_cycles = 0;
    scan_seen_end = 1'b0;
    busy_at_limit = 1'b0;
    while (lock_count == locks_before && miss_count == misses_before
           && cycle < scan_begin + 400_000) begin
      if (since_frame + 1 >= FRAME_CYCLES) begin
        send_frame_start();
        frames_sent++;
        since_frame = 0;
        if (frames_sent == cfg_frames) busy_at_limit = u_dut.u_corr.busy;
      end else begin
        drive_idle(1);
        since_frame++;
      end
      if (!scan_seen_end && !u_dut.u_corr.busy) begin
        scan_seen_end = 1'b1;
        scan_cycles = cycle - scan_begin;
      end
    end
    drive_idle(4);
    expected_cycles = cfg_all ? longint'(len / BINS) * ((cfg_marker_len + 30) / BINS)
                    : longint'(len / 256) * ((cfg_marker_len + BINS - 1) / BINS);
    $display(
        "FIGURE fsync_dense_%0s%0s scan_cycles=%0d groups_cycles=%0d frames_at_decision=%0d pass=%0d",
        cfg_all ? "all_offsets" : "pilot_aligned", noise ? "_noise" : "", scan_cycles,
        expected_cycles, frames_sent, decision.pass);
    if (!busy_at_limit) fail("frame start FRAMES did not come during the scan");
    if (!scan_seen_end) fail("no decision after the scan");
    if (scan_cycles < expected_cycles || scan_cycles > expected_cycles + 30) begin
      fail($sformatf("scan took %0d cycles, groups need %0d", scan_cycles, expected_cycles));
    end
    if (ctl.fs_peak_offset != decision.offset) begin
      fail($sformatf("peak offset %0d, model %0d", ctl.fs_peak_offset, decision.offset));
    end
    if (decision.pass) begin
      if (lock_count != locks_before + 1 || miss_count != misses_before) begin
        fail("the pass of a scan that ended after frame start FRAMES did not lock");
      end
      if (!noise && ctl.fs_peak_offset != true_offset) fail("locked on the wrong offset");
    end else begin
      if (miss_count != misses_before + 1 || lock_count != locks_before) begin
        fail("the failure of a scan that ended after frame start FRAMES was no miss");
      end
      if (!ctl.fs_busy) fail("no new clear after the miss");
    end
  endtask

  // Tracking at the figure light level: false slips over many locked frames.
  // BAD is set out of reach so that lock is kept, and the runs of three bad
  // windows that would drop lock at the reset value are counted instead.
  task automatic test_track_figure(input int unsigned frames);
    configure(255, 1024, 1'b0);
    true_offset = 256 * (rnd32() % 256);
    signal_prob = 0.05;
    dark_prob = 1.0e-5;
    junk_prob = 0.0;
    restart();
    expect_lock(true_offset);
    signal_prob = 0.001;
    scaled_rule_slips = 0;
    bad_windows_seen = 0;
    bad_runs_seen = 0;
    track_frames(frames);
    check_judges();
    $display(
        "FIGURE fsync_track window=%0d frames=%0d windows=%0d false_slips=%0d scaled_rule_slips=%0d bad_windows=%0d bad_runs_of_3=%0d",
        cfg_window, frames, frames / cfg_window, slip_count, scaled_rule_slips, bad_windows_seen,
        bad_runs_seen);
    if (slip_count != 0) fail($sformatf("%0d false slips", slip_count));
    if (!ctl.fs_locked) fail("lock lost");
  endtask

  // Real one-slot steps at the figure light level: frames from each step to
  // its slip, which the four-count floor lengthens in dim light
  localparam int unsigned SLIP_FRAMES_MAX = 400;

  task automatic test_slip_figure(input int unsigned steps);
    int unsigned total;
    int unsigned longest;
    configure(255, 1024, 1'b0);
    true_offset = 256 * (1 + rnd32() % 254);
    signal_prob = 0.05;
    dark_prob = 1.0e-5;
    junk_prob = 0.0;
    restart();
    expect_lock(true_offset);
    signal_prob = 0.001;
    track_frames(cfg_window + 2);
    total = 0;
    longest = 0;
    for (int unsigned step = 0; step < steps; step++) begin
      int unsigned frames;
      true_offset = (true_offset + len + (step % 2 == 0 ? 1 : -1)) % len;
      frames = 0;
      while (slip_count == step && frames < SLIP_FRAMES_MAX) begin
        track_frames(1);
        frames++;
      end
      if (slip_count != step + 1) begin
        fail($sformatf("step %0d: %0d slips after %0d frames", step + 1, slip_count, frames));
        break;
      end
      total += frames;
      if (frames > longest) longest = frames;
      track_frames(2 * (cfg_window == 0 ? 1 : cfg_window) + 2);
      if (offset_in_effect != true_offset) begin
        fail($sformatf("step %0d: offset %0d, marker at %0d", step + 1, offset_in_effect,
                       true_offset));
      end
    end
    check_judges();
    $display("FIGURE fsync_slip_figure window=%0d steps=%0d mean_frames=%0.1f longest_frames=%0d",
             cfg_window, steps, real'(total) / steps, longest);
  endtask

  // Tracking at the figure light is specified for FS_TRACK as it comes out
  // of reset, with the acquisition settings of the frame-sync figure
  localparam int unsigned RESET_LEN_M1 = 255;
  localparam int unsigned RESET_MARKER_LEN = 1024;
  localparam int unsigned RESET_FRAMES = 64;
  localparam int unsigned RESET_WINDOW = 32;
  localparam int unsigned RESET_BAD = 9;
  localparam int unsigned FIGURE_MIN_PEAK = 12;
  localparam int unsigned PILOT_RATIO = 'h20;
  localparam int unsigned ALL_OFFSETS_RATIO = 'h12;

  // Whole windows after a step of the marker by one slot or by two, within
  // which the window that completes the correction must end
  localparam int unsigned STEP_WINDOWS_MAX = 6;
  localparam int unsigned DOUBLE_STEP_WINDOWS_MAX = 8;

  // Acquisitions tried before a lock counts as lost for good
  localparam int unsigned LOCK_ATTEMPTS = 4;

  task automatic figure_settings(input bit all);
    cfg_accumulate = all ? FIGURE_FRAMES - SCAN_FRAMES_ALL : FIGURE_FRAMES - SCAN_FRAMES_PILOT;
    cfg_frames = RESET_FRAMES;
    cfg_min_peak = FIGURE_MIN_PEAK;
    cfg_ratio = all ? ALL_OFFSETS_RATIO : PILOT_RATIO;
    cfg_window = RESET_WINDOW;
    cfg_bad = RESET_BAD;
    configure(RESET_LEN_M1, RESET_MARKER_LEN, all);
    signal_prob = 0.001;
    dark_prob = 1.0e-5;
    junk_prob = 0.0;
  endtask

  function automatic int offset_error(input int unsigned value);
    int error;
    error = int'((value + len - true_offset) % len);
    return error > int'(len / 2) ? error - int'(len) : error;
  endfunction

  function automatic int unsigned magnitude(input int value);
    return value < 0 ? -value : value;
  endfunction

  // Tallies of the step tests
  int acquisitions;
  int lock_losses;
  int false_slips;
  int locked_frames;

  // A marker position that the mode can acquire
  function automatic int unsigned fresh_offset();
    return cfg_all ? rnd32() % len : 256 * (1 + rnd32() % (len / 256 - 2));
  endfunction

  // Acquisition at the figure light until a lock. After a loss of lock the
  // unit is already acquiring, so there is no restart then.
  task automatic lock_at_figure(input bit from_restart, output bit ok);
    bit locked_ok;
    if (from_restart) restart();
    track_state = TRACK_APPLY;
    model_bad_run = 0;
    locked_ok = 1'b0;
    for (int attempt = 0; attempt < LOCK_ATTEMPTS && !locked_ok; attempt++) begin
      acquire(locked_ok, 1'b1);
      acquisitions++;
    end
    ok = locked_ok && ctl.fs_peak_offset == true_offset;
    if (!locked_ok) begin
      fail($sformatf("no lock in %0d acquisitions", LOCK_ATTEMPTS));
    end else if (!ok) begin
      fail($sformatf("locked at %0d, marker at %0d", ctl.fs_peak_offset, true_offset));
    end
  endtask

  // Frames with the marker in place. Any arm is a false slip, and a loss of
  // lock is followed by a new acquisition.
  task automatic hold_marker(input int unsigned frames, output bit ok);
    int arms_seen;
    ok = 1'b1;
    for (int unsigned frame = 0; frame < frames && ok; frame++) begin
      arms_seen = arms.size();
      track_frames(1);
      locked_frames++;
      if (arms.size() != arms_seen) begin
        false_slips += arms.size() - arms_seen;
        fail($sformatf("false slip to %0d, marker at %0d", arms[$], true_offset));
      end
      if (model_bad_run == (cfg_bad == 0 ? 1 : cfg_bad)) begin
        lock_losses++;
        $display("lock lost after %0d locked frames, marker at %0d", locked_frames, true_offset);
        // Pilot-aligned acquisition cannot find a marker that has left the
        // pilot grid, so the light comes back on it
        true_offset = fresh_offset();
        lock_at_figure(1'b0, ok);
      end
    end
  endtask

  typedef enum int {
    STEP_RIGHT,
    STEP_WRONG,
    STEP_LATE,
    STEP_LOST
  } step_e;

  int unsigned step_windows;
  int unsigned step_frames;
  int unsigned step_phase;

  // Moves the marker by delta slots and tracks until the offset in effect is
  // the marker's again. An arm that leaves the offset further from the
  // marker than the one before makes the step wrong, whatever follows.
  // Windows count from the first one that starts after the step.
  task automatic step_marker(input int delta, input int unsigned windows_max, output step_e result);
    int windows_start;
    int arms_seen;
    int unsigned reference;
    bit wrong;
    true_offset = (true_offset + len + delta) % len;
    windows_start = model_windows;
    step_phase = track_state == TRACK_RUN ? model_window_frames : 0;
    if (step_phase != 0) windows_start++;
    arms_seen = arms.size();
    reference = pending ? pending_offset : offset_in_effect;
    wrong = 1'b0;
    step_frames = 0;
    forever begin
      track_frames(1);
      step_frames++;
      step_windows = model_windows > windows_start ? model_windows - windows_start : 0;
      while (arms_seen < arms.size()) begin
        if (magnitude(offset_error(arms[arms_seen])) > magnitude(offset_error(reference))) begin
          wrong = 1'b1;
        end
        reference = arms[arms_seen];
        arms_seen++;
      end
      if (model_bad_run == (cfg_bad == 0 ? 1 : cfg_bad)) begin
        result = STEP_LOST;
        return;
      end
      if (!pending && offset_in_effect == true_offset) begin
        result = wrong ? STEP_WRONG : step_windows > windows_max ? STEP_LATE : STEP_RIGHT;
        return;
      end
      // Follow a late correction for as long again, then give up
      if (step_windows > 2 * windows_max + 4) begin
        result = wrong ? STEP_WRONG : STEP_LATE;
        return;
      end
    end
  endtask

  // Marker steps of size slots, alternately up and down, steps of each sign.
  // With at_lock every step comes at the lock of its own acquisition, in
  // either mode, otherwise they follow each other in one lock.
  task automatic test_steps(input int unsigned steps, input int unsigned size, input bit at_lock);
    int unsigned windows_max;
    int tally[step_e];
    int unsigned total_windows;
    int unsigned longest;
    int first_sign;
    bit ok;
    string cases;
    windows_max = size == 1 ? STEP_WINDOWS_MAX : DOUBLE_STEP_WINDOWS_MAX;
    figure_settings(cfg_all);
    tally[STEP_RIGHT] = 0;
    tally[STEP_WRONG] = 0;
    tally[STEP_LATE] = 0;
    tally[STEP_LOST] = 0;
    total_windows = 0;
    longest = 0;
    cases = "";
    ok = 1'b1;
    first_sign = rnd32() % 2 == 0 ? 1 : -1;
    true_offset = fresh_offset();
    if (!at_lock) begin
      lock_at_figure(1'b1, ok);
      if (ok) hold_marker(cfg_window + 2, ok);
    end
    for (int unsigned step = 0; step < 2 * steps && ok; step++) begin
      step_e result;
      int delta;
      delta = (step % 2 == 0 ? first_sign : -first_sign) * int'(size);
      // Before the realignment or in the first window after it
      if (at_lock) begin
        true_offset = fresh_offset();
        lock_at_figure(1'b1, ok);
        if (ok) hold_marker(rnd32() % (cfg_window + 1), ok);
        if (!ok) break;
      end
      step_marker(delta, windows_max, result);
      tally[result]++;
      if (verbose) begin
        $display("step %0d: %s%0d %s after %0d frames, %0d whole windows", step + 1,
                 delta > 0 ? "+" : "-", size, result.name(), step_frames, step_windows);
      end
      if (result != STEP_RIGHT) begin
        cases = {
          cases,
          $sformatf(
              " step%0d:%s_%s%0d_at_frame_%0d_of_a_window_after_%0d_windows_offset_%0d_marker_%0d",
              step + 1,
              result.name(),
              delta > 0 ? "+" : "-",
              size,
              step_phase,
              step_windows,
              offset_in_effect,
              true_offset
          )
        };
      end
      if (result == STEP_RIGHT || result == STEP_LATE) begin
        total_windows += step_windows;
        if (step_windows > longest) longest = step_windows;
      end
      // Start the next step from a fresh lock whenever this one ended off
      // the marker
      if (result == STEP_LOST) begin
        lock_losses++;
        true_offset = fresh_offset();
        lock_at_figure(1'b0, ok);
      end else if (pending || offset_in_effect != true_offset) begin
        true_offset = fresh_offset();
        lock_at_figure(1'b1, ok);
      end
      // And in a random phase of the window
      if (ok && !at_lock) hold_marker(cfg_window + 1 + rnd32() % cfg_window, ok);
    end
    check_judges();
    $display(
        "FIGURE fsync_steps mode=%0s size=%0d window=%0d bad=%0d steps=%0d+%0d right=%0d wrong_way=%0d late=%0d lost=%0d false_slips=%0d lock_losses=%0d mean_windows=%0.2f longest_windows=%0d bound=%0d acquisitions=%0d",
        cfg_all ? "all_offsets" : "pilot_aligned", size, cfg_window, cfg_bad, steps, steps,
        tally[STEP_RIGHT], tally[STEP_WRONG], tally[STEP_LATE], tally[STEP_LOST], false_slips,
        lock_losses, real'(total_windows) / (tally[STEP_RIGHT] + tally[STEP_LATE] == 0 ? 1
        : tally[STEP_RIGHT] + tally[STEP_LATE]), longest, windows_max, acquisitions);
    $display("FIGURE cases:%s", cases.len() == 0 ? " none" : cases);
    if (tally[STEP_RIGHT] != 2 * steps) begin
      fail($sformatf("%0d of %0d steps corrected the right way within %0d windows",
                     tally[STEP_RIGHT], 2 * steps, windows_max));
    end
  endtask

  // Locked frames at the figure light with the marker in place
  task automatic test_hold(input int unsigned frames);
    bit ok;
    figure_settings(1'b0);
    true_offset = 256 * (rnd32() % (len / 256));
    lock_at_figure(1'b1, ok);
    locked_frames = 0;
    if (ok) hold_marker(frames, ok);
    check_judges();
    $display(
        "FIGURE fsync_hold window=%0d bad=%0d locked_frames=%0d windows=%0d false_slips=%0d lock_losses=%0d",
        cfg_window, cfg_bad, locked_frames, model_windows, false_slips, lock_losses);
    if (!ctl.fs_locked) fail("lock lost at the end");
  endtask

  // Writes of the mode, ACCUMULATE and LEN during accumulation, during a scan
  // and while tracking start acquisition over on a cleared histogram. The
  // records sent before the write would move the peak count if they were
  // kept. MIN_PEAK and RATIO are read when the scan ends.
  typedef enum int {
    CHANGE_MODE,
    CHANGE_ACCUMULATE,
    CHANGE_LEN
  } change_e;

  task automatic apply_change(input change_e what);
    @(posedge clk);
    rec.valid <= '0;
    rec.frame_start <= 1'b0;
    case (what)
      CHANGE_MODE: begin
        cfg_all = !cfg_all;
        ctl.fs_all_offsets <= cfg_all;
      end
      CHANGE_ACCUMULATE: begin
        cfg_accumulate = cfg_accumulate == 8 ? 6 : 8;
        ctl.fs_accumulate <= 8'(cfg_accumulate);
      end
      default: begin
        cfg_len_m1 = cfg_len_m1 == 15 ? 14 : 15;
        len = 256 * (cfg_len_m1 + 1);
        len_pilots_m1 <= PILOT_INDEX_W'(cfg_len_m1);
      end
    endcase
  endtask

  task automatic change_and_relock(input change_e what, input int unsigned where);
    int locks_before;
    int misses_before;
    int unsigned marker_at;
    restart();
    wait_busy_done();
    model_clear();
    marker_at = cfg_all ? rnd32() % len : 256 * (rnd32() % (len / 256));
    true_offset = marker_at;
    if (where == 0) begin
      for (int unsigned frame = 0; frame < 3; frame++) begin
        send_records(1'b1, 1'b0, 1'b0);
        send_frame_start();
      end
    end else if (where == 1) begin
      for (int unsigned frame = 0; frame < cfg_accumulate; frame++) begin
        dense_frame = frame == 0;
        send_records(1'b1, 1'b0, 1'b1);
        send_frame_start();
      end
      dense_frame = 1'b0;
      while (!u_dut.u_corr.busy) drive_idle(1);
      drive_idle(100);
      if (!u_dut.u_corr.busy) fail("the scan ended before the write");
    end else begin
      expect_lock(marker_at);
      track_frames(cfg_window + 2);
      check_judges();
    end
    locks_before = lock_count;
    misses_before = miss_count;
    apply_change(what);
    drive_idle(4);
    if (u_dut.u_corr.busy) fail($sformatf("%s: scan still running", what.name()));
    if (!ctl.fs_busy) fail($sformatf("%s: no new clear", what.name()));
    if (ctl.fs_locked) fail($sformatf("%s: LOCKED held", what.name()));
    if (lock_count != locks_before || miss_count != misses_before) begin
      fail($sformatf("%s: a lock or miss came with the restart", what.name()));
    end
    track_state = TRACK_APPLY;
    expected_judges.delete();
    dut_judges.delete();
    expected_verdicts.delete();
    dut_verdicts.delete();
    model_bad_run = 0;
    // Somewhere else, off the pilot grid where the mode allows it
    true_offset = cfg_all ? (marker_at + 37 + rnd32() % 200) % len
                : 256 * ((marker_at / 256 + 1 + rnd32() % 3) % (len / 256));
    expect_lock(true_offset);
    $display("config: %s at %s, relocked at %0d", what.name(),
             where == 0 ? "accumulation" : where == 1 ? "scan" : "tracking", true_offset);
  endtask

  task automatic test_config();
    int locks_before;
    configure(15, 1024, 1'b0);
    for (int where = 0; where < 3; where++) begin
      change_and_relock(CHANGE_MODE, where);
      change_and_relock(CHANGE_ACCUMULATE, where);
      change_and_relock(CHANGE_LEN, where);
    end
    // MIN_PEAK out of reach at the start, lowered during accumulation
    restart();
    wait_busy_done();
    model_clear();
    true_offset = cfg_all ? rnd32() % len : 256 * (rnd32() % (len / 256));
    @(posedge clk);
    ctl.fs_min_peak <= 16'hFFFF;
    locks_before = lock_count;
    for (int unsigned frame = 0; frame < cfg_accumulate; frame++) begin
      if (frame == cfg_accumulate / 2) ctl.fs_min_peak <= 16'(cfg_min_peak);
      send_records(1'b1, 1'b0, 1'b0);
      send_frame_start();
    end
    send_records(1'b0, 1'b0, 1'b0);
    wait_busy_done();
    if (lock_count != locks_before + 1 || ctl.fs_peak_offset != true_offset) begin
      fail("MIN_PEAK written during accumulation was not the one the test used");
    end
  endtask

  // A lock at the last scan an acquisition allows, then a lower FRAMES for a
  // while and a larger ACCUMULATE. The scans already made belong to the
  // acquisition under the old settings until the clear that the ACCUMULATE
  // write starts, and the new acquisition locks.
  task automatic test_accumulate_change();
    int unsigned reach;
    int locks_before;
    reach = cfg_min_peak;
    cfg_frames = 8;
    cfg_accumulate = 2;
    configure(15, 1024, 1'b0);
    true_offset = 256 * (rnd32() % (len / 256));
    restart();
    wait_busy_done();
    model_clear();
    @(posedge clk);
    ctl.fs_min_peak <= 16'hFFFF;
    locks_before = lock_count;
    for (int unsigned scan = 0; scan < cfg_frames / cfg_accumulate; scan++) begin
      if (scan == cfg_frames / cfg_accumulate - 1) ctl.fs_min_peak <= 16'(reach);
      for (int unsigned frame = 0; frame < cfg_accumulate; frame++) begin
        send_records(1'b1, 1'b0, 1'b0);
        send_frame_start();
      end
      send_records(1'b0, 1'b0, 1'b0);
      wait_busy_done();
    end
    if (lock_count != locks_before + 1 || miss_count != 0 || !ctl.fs_locked) begin
      fail($sformatf("%0d locks and %0d misses over the four scans, one lock expected",
                     lock_count - locks_before, miss_count));
    end
    // A lower FRAMES starts nothing over
    @(posedge clk);
    ctl.fs_frames <= 8'(cfg_accumulate);
    drive_idle(8);
    if (!ctl.fs_locked) fail("lock lost at a write of FRAMES");
    ctl.fs_frames <= 8'(cfg_frames);
    locks_before = lock_count;
    apply_change(CHANGE_ACCUMULATE);
    drive_idle(4);
    if (!ctl.fs_busy || ctl.fs_locked) fail("ACCUMULATE written while locked started no clear");
    if (lock_count != locks_before || miss_count != 0) fail("a cause came with the restart");
    track_state = TRACK_APPLY;
    expected_judges.delete();
    dut_judges.delete();
    expected_verdicts.delete();
    dut_verdicts.delete();
    model_bad_run = 0;
    expect_lock(true_offset);
  endtask

  // LEN written in the cycle that arms a locked offset beyond the new LEN.
  // The offset belongs to the acquisition under the old LEN, and the write
  // starts a new acquisition with a clear.
  task automatic test_len_at_lock();
    int locks_before;
    configure(15, 1024, 1'b0);
    true_offset = 256 * (8 + rnd32() % 8);
    restart();
    wait_busy_done();
    model_clear();
    fork
      begin
        @(posedge clk iff u_dut.u_ctrl.state == u_dut.u_ctrl.ST_TEST);
        len_pilots_m1 <= PILOT_INDEX_W'(7);
      end
    join_none
    locks_before = lock_count;
    for (int unsigned frame = 0; frame < cfg_accumulate; frame++) begin
      send_records(1'b1, 1'b0, 1'b0);
      send_frame_start();
    end
    send_records(1'b0, 1'b0, 1'b0);
    wait_busy_done();
    if (lock_count != locks_before + 1) fail("no lock at the first scan");
    if (arms.size() == 0 || arms[$] != true_offset) fail("the lock armed no offset");
    if (ctl.fs_locked) fail("LOCKED held after LEN changed");
    cfg_len_m1 = 7;
    len = 256 * (cfg_len_m1 + 1);
    track_state = TRACK_APPLY;
    expected_judges.delete();
    dut_judges.delete();
    expected_verdicts.delete();
    dut_verdicts.delete();
    model_bad_run = 0;
    true_offset = 256 * (rnd32() % (len / 256));
    expect_lock(true_offset);
  endtask

  // Two records a cycle on new words of one bank outrun the update pipes,
  // which manage half a word a cycle there. Every word gets one hit, so the
  // hits missing from the banks must match the drop pulses one for one.
  localparam int unsigned OVERFLOW_WORDS = 200;

  hword_t peek_word[BANKS];
  int unsigned peek_row;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_peek
    assign peek_word[bank] = u_dut.u_hist.g_bank[bank].u_ram.g_macro.g_256x256.u_macro.u_model.mem[
        peek_row];
  end

  task automatic test_overflow();
    int unsigned sent_slots[$];
    int unsigned kept;
    int unsigned stray;
    configure(255, 1024, 1'b0);
    true_offset = 0;
    restart();
    wait_busy_done();
    lost_count = 0;
    for (int unsigned word = 0; word < OVERFLOW_WORDS; word += 2) begin
      logic [LANES-1:0][SLOT_W-1:0] slots;
      record_t [LANES-1:0] words;
      for (int lane = 0; lane < LANES; lane++) begin
        int unsigned slot;
        slot = 256 * (word + lane) + rnd32() % 16;
        sent_slots.push_back(slot);
        slots[lane] = SLOT_W'(slot);
        words[lane] = make_record(slot, 0);
      end
      @(posedge clk);
      rec.valid <= 2'b11;
      rec.frame_start <= 1'b0;
      rec.word <= words;
      rec.mapped_slot <= slots;
    end
    drive_idle(1);
    repeat (cfg_accumulate) send_frame_start();
    drive_idle(SETTLE);
    while (!u_dut.u_hist.idle) drive_idle(1);
    // Owed pulses leave one a cycle
    drive_idle(OVERFLOW_WORDS);
    kept = 0;
    stray = 0;
    for (int unsigned slot = 0; slot < len; slot++) begin
      int unsigned count;
      peek_row = (slot >> BIN_SEL_W) >> BANK_SEL_W;
      #1ps;
      count = peek_word[(slot>>BIN_SEL_W)%BANKS][slot%BINS];
      if (count > 1 || (count == 1 && !(slot inside {sent_slots}))) stray++;
      kept += count;
    end
    $display("overflow: %0d hits sent, %0d kept, %0d drop pulses", OVERFLOW_WORDS, kept,
             lost_count);
    if (lost_count == 0) fail("the queue never overflowed");
    if (kept + lost_count != OVERFLOW_WORDS) begin
      fail($sformatf("%0d hits kept and %0d pulses for %0d hits", kept, lost_count, OVERFLOW_WORDS));
    end
    if (stray != 0) fail($sformatf("%0d bins hold counts that were never sent", stray));
    overflow_toggle();
    lost_count = 0;
  endtask

  // A second burst, then while its pulses are still owed the cause is
  // cleared (as a W1C would) and ENABLE is cleared and set again two cycles
  // apart. Each pulse sets the cause, so the cause comes back while pulses
  // are owed, and none may follow the new ENABLE, because they belong to the
  // stopped search.
  bit cause_model;

  always @(posedge clk) begin
    if (drop_counted) cause_model <= 1'b1;
  end

  task automatic overflow_toggle();
    int unsigned owed;
    restart();
    wait_busy_done();
    for (int unsigned word = 0; word < OVERFLOW_WORDS; word += 2) begin
      logic [LANES-1:0][SLOT_W-1:0] slots;
      record_t [LANES-1:0] words;
      for (int lane = 0; lane < LANES; lane++) begin
        int unsigned slot;
        slot = 256 * (word + lane) + rnd32() % 16;
        slots[lane] = SLOT_W'(slot);
        words[lane] = make_record(slot, 0);
      end
      @(posedge clk);
      rec.valid <= 2'b11;
      rec.frame_start <= 1'b0;
      rec.word <= words;
      rec.mapped_slot <= slots;
    end
    drive_idle(1);
    owed = u_dut.u_hist.drops_owed;
    if (owed < 10) fail($sformatf("only %0d pulses owed after the burst", owed));
    @(negedge clk);
    cause_model = 1'b0;
    drive_idle(3);
    if (!cause_model) fail("no pulse after the cause was cleared with pulses owed");
    enable(1'b0);
    drive_idle(1);
    enable(1'b1);
    @(negedge clk);
    lost_count = 0;
    drive_idle(OVERFLOW_WORDS);
    $display("overflow: %0d pulses owed after the second burst, %0d after ENABLE was set again",
             owed, lost_count);
    if (lost_count != 0) fail($sformatf("%0d pulses after ENABLE was set again", lost_count));
    if (u_dut.u_hist.drops_owed != 0) fail("pulses still owed after ENABLE was set again");
  endtask

  // Correlator surface: the scores of one scan, with the histogram and
  // marker behind them, for the check script to recompute
  task automatic test_surface(input int unsigned len_m1, input int unsigned length);
    score_t scores[$];
    int unsigned offsets[$];
    string dir;
    int fd;
    if (!$value$plusargs("dir=%s", dir)) begin
      fail("no +dir for the surface files");
      return;
    end
    configure(len_m1, length, cfg_all);
    true_offset = cfg_all ? rnd32() % len : 256 * (rnd32() % (len / 256));
    restart();
    wait_busy_done();
    model_clear();
    for (int unsigned frame = 0; frame < cfg_accumulate; frame++) begin
      send_records(1'b1, 1'b0, frame % 2 == 0);
      send_frame_start();
    end
    while (!u_dut.u_corr.busy) drive_idle(1);
    while (u_dut.u_corr.busy) begin
      @(posedge clk);
      rec.valid <= '0;
      rec.frame_start <= 1'b0;
      if (u_dut.u_corr.result_valid) begin
        scores.push_back(u_dut.u_corr.result_score);
        offsets.push_back(u_dut.u_corr.result_offset);
      end
    end
    fd = $fopen({dir, "/surface.txt"}, "w");
    if (fd == 0) begin
      fail($sformatf("cannot write %s/surface.txt", dir));
      return;
    end
    $fdisplay(fd, "len %0d marker_len %0d all %0d", len, cfg_marker_len, cfg_all);
    for (int unsigned j = 0; j < cfg_marker_len; j++) $fwrite(fd, "%0d", marker[j]);
    $fdisplay(fd, "");
    foreach (hist[bin]) $fdisplay(fd, "h %0d", hist[bin]);
    foreach (scores[i]) $fdisplay(fd, "s %0d %0d", offsets[i], scores[i]);
    $fclose(fd);
    $display("surface: %0d scores written", scores.size());
  endtask

  // Verdicts against the window rule over good windows, one- and two-slot
  // slips, bad windows up to the loss of lock and a reacquisition, with
  // frame numbers that cross the 48-bit wrap. Then ENABLE falls, and later
  // the reset comes, between a window's closing frame start and its
  // verdict, and neither that window nor the frame start in the first
  // cycle after the reset may give a verdict.
  task automatic close_and_stop(input bit by_reset);
    int unsigned window_frames;
    int unsigned gap;
    window_frames = cfg_window == 0 ? 1 : cfg_window;
    while (track_state != TRACK_RUN || model_window_frames != window_frames - 1) track_frames(1);
    check_judges();
    send_records(1'b0, 1'b1, 1'b0);
    send_frame_start();
    gap = rnd32() % (VERDICT_LATENCY - 1);
    drive_idle(gap);
    if (by_reset) begin
      @(posedge clk);
      rst_n <= 1'b0;
      drive_idle(3);
      @(posedge clk);
      rst_n <= 1'b1;
      rec.valid <= 2'b11;
      rec.frame_start <= 1'b1;
      frame_number++;
      rec.word[0] <= pack_frame_first(1'b0, 1'b0, FRAME_W'(frame_number));
      rec.word[1] <= pack_frame_second(SERVO_OPEN_LOOP, '0, '0);
      rec.mapped_slot <= '0;
    end else begin
      enable(1'b0);
    end
    drive_idle(SETTLE);
    if (dut_verdicts.size() != 0) begin
      fail($sformatf("%0d verdicts after %s %0d cycles after the closing frame start",
                     dut_verdicts.size(), by_reset ? "the reset" : "ENABLE fell", gap + 1));
    end
    dut_verdicts.delete();
    dut_judges.delete();
    model_window_clear();
    track_state   = TRACK_APPLY;
    model_bad_run = 0;
  endtask

  task automatic test_verdict();
    int unsigned window_frames;
    real signal_kept;
    real dark_kept;
    window_frames = cfg_window == 0 ? 1 : cfg_window;
    configure(15, 1024, 1'b0);
    frame_number = (longint'(1) << FRAME_W) - 40 - rnd32() % 20;
    true_offset = 256 * (1 + rnd32() % 14);
    restart();
    expect_lock(true_offset);
    track_frames(2 * window_frames + 1);
    true_offset = (true_offset + 1) % len;
    track_frames(3 * window_frames + 2);
    true_offset = (true_offset + len - 2) % len;
    track_frames(4 * window_frames + 2);
    check_judges();
    if (offset_in_effect != true_offset) begin
      fail($sformatf("offset %0d after the slips, marker at %0d", offset_in_effect, true_offset));
    end
    if (frame_number < (longint'(1) << FRAME_W)) fail("the frame number did not wrap");
    signal_kept = signal_prob;
    dark_kept = dark_prob;
    signal_prob = 0.0;
    dark_prob = 0.0;
    track_frames(window_frames * (cfg_bad + 2) + 4);
    check_judges();
    if (ctl.fs_locked) fail("lock held after BAD bad windows");
    // Pilot-aligned acquisition finds only a marker on the pilot grid
    signal_prob = signal_kept;
    dark_prob = dark_kept;
    true_offset = 256 * (1 + rnd32() % 14);
    track_state = TRACK_APPLY;
    model_bad_run = 0;
    expect_lock(true_offset);
    track_frames(window_frames + 2);
    check_judges();
    close_and_stop(1'b0);
    restart();
    expect_lock(true_offset);
    track_frames(window_frames + 2);
    check_judges();
    close_and_stop(1'b1);
    expect_lock(true_offset);
    track_frames(2 * window_frames + 2);
    check_judges();
    $display("verdicts checked: %0d good, %0d bad, %0d slipping",
             verdicts_checked.exists(VERDICT_GOOD) ? verdicts_checked[VERDICT_GOOD] : 0,
             verdicts_checked.exists(VERDICT_BAD) ? verdicts_checked[VERDICT_BAD] : 0,
             verdicts_checked.exists(VERDICT_SLIP) ? verdicts_checked[VERDICT_SLIP] : 0);
    if (verdicts_checked.size() != 3) fail("not every verdict kind was checked");
  endtask

  int unsigned runs;
  int unsigned permille;
  int unsigned steps;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "acquire";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 4_000_000;
    if (!$value$plusargs("runs=%d", runs)) runs = 100;
    if (!$value$plusargs("steps=%d", steps)) steps = 1;
    rng_seed(seed);
    random_marker();
    if ($test$plusargs("blocks")) block_marker();
    if ($test$plusargs("zero_marker")) marker = '0;
    cfg_accumulate = 8;
    cfg_frames = 24;
    cfg_min_peak = 8;
    cfg_ratio = 8'h20;
    cfg_window = 4;
    cfg_bad = 3;
    cfg_all = $test$plusargs("all");
    force_burst = $test$plusargs("burst");
    verbose = $test$plusargs("verbose");
    signal_prob = 0.05;
    dark_prob = 0.0005;
    junk_prob = 0.002;
    void'($value$plusargs("ratio=%h", cfg_ratio));
    void'($value$plusargs("window=%d", cfg_window));
    void'($value$plusargs("accumulate=%d", cfg_accumulate));
    void'($value$plusargs("frames=%d", cfg_frames));
    if ($value$plusargs("signal_permille=%d", permille)) signal_prob = permille / 1000.0;
    if ($value$plusargs("dark_permille=%d", permille)) dark_prob = permille / 1000.0;
    offset_in_effect = 0;
    pending = 1'b0;
    frame_number = 0;
    cycle = 0;
    lock_count = 0;
    miss_count = 0;
    slip_count = 0;
    lost_count = 0;
    errors = 0;
    model_windows = 0;
    acquisitions = 0;
    lock_losses = 0;
    false_slips = 0;
    locked_frames = 0;
    rec.valid = '0;
    rec.frame_start = 1'b0;
    rec.word = '0;
    rec.mapped_slot = '0;
    offset.applied = 1'b0;
    offset.offset_active = '0;
    ctl.fs_enable = 1'b0;
    ctl.fs_all_offsets = 1'b0;
    ctl.fs_frames = '0;
    ctl.fs_accumulate = '0;
    ctl.fs_min_peak = '0;
    ctl.fs_ratio = '0;
    ctl.fs_track_window = '0;
    ctl.fs_track_bad = '0;
    ctl.marker = '0;
    len_pilots_m1 = '0;
    marker_len = '0;
    track_state = TRACK_APPLY;
    model_bad_run = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    case (test_name)
      "acquire": begin
        int unsigned len_m1;
        int unsigned length;
        if (!$value$plusargs("len_m1=%d", len_m1)) len_m1 = 15;
        if (!$value$plusargs("marker_len=%d", length)) length = 1024;
        test_acquire(len_m1, cfg_all, length);
      end
      "slip_plus": test_slip(1, steps);
      "slip_minus": test_slip(-1, steps);
      "slip_wrap": test_slip_wrap();
      "lost": test_lost();
      "noise": test_noise();
      "relock": test_relock();
      "reset": test_reset();
      "figure": begin
        // Accumulate so that the decision, busy time included, falls within
        // 64 frames. Over 65,536 offsets the best false shift comes much
        // closer to the true peak than over 256, so the ratio is lower.
        bit noise;
        noise = $test$plusargs("noise");
        cfg_accumulate = cfg_all ? FIGURE_FRAMES - SCAN_FRAMES_ALL : FIGURE_FRAMES - SCAN_FRAMES_PILOT;
        cfg_frames = noise ? cfg_accumulate : 255;
        cfg_min_peak = 12;
        cfg_ratio = cfg_all ? 8'h12 : 8'h20;
        test_figure(runs, noise);
      end
      "overflow": test_overflow();
      "dense": begin
        cfg_accumulate = cfg_all ? FIGURE_FRAMES - SCAN_FRAMES_ALL : FIGURE_FRAMES - SCAN_FRAMES_PILOT;
        cfg_frames = FIGURE_FRAMES;
        cfg_min_peak = 12;
        cfg_ratio = cfg_all ? 8'h12 : 8'h20;
        test_dense($test$plusargs("noise"));
      end
      "track_figure": begin
        int unsigned frames;
        if (!$value$plusargs("frames=%d", frames)) frames = 2000;
        cfg_accumulate = FIGURE_FRAMES - SCAN_FRAMES_PILOT;
        cfg_min_peak = 12;
        cfg_bad = 255;
        test_track_figure(frames);
      end
      "config": test_config();
      "accumulate_change": test_accumulate_change();
      "len_at_lock": test_len_at_lock();
      "verdict": test_verdict();
      "slip_figure": begin
        cfg_accumulate = FIGURE_FRAMES - SCAN_FRAMES_PILOT;
        cfg_min_peak = 12;
        cfg_bad = 255;
        test_slip_figure(steps);
      end
      "steps": begin
        int unsigned size;
        if (!$value$plusargs("size=%d", size)) size = 1;
        test_steps(steps, size, $test$plusargs("at_lock"));
      end
      "hold": begin
        int unsigned frames;
        if (!$value$plusargs("frames=%d", frames)) frames = 10_000;
        test_hold(frames);
      end
      "surface": begin
        int unsigned len_m1;
        int unsigned length;
        if (!$value$plusargs("len_m1=%d", len_m1)) len_m1 = 15;
        if (!$value$plusargs("marker_len=%d", length)) length = 1024;
        test_surface(len_m1, length);
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    if (lost_count != 0) fail($sformatf("%0d histogram updates lost", lost_count));
    drive_idle(4);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
