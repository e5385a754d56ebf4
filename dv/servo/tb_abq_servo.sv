// Unit testbench of the closed servo loop with the slot map behind it. The
// bench stands in for the merge: it emits pilot events quantized to fine
// units (with jitter, missing pilots, dropouts and noise pulses) and, for
// the photon test, in-gate detections, in time order with a watermark. Its
// own model knows the true slot grid, and a monitor reads every epoch
// against it.
module tb_abq_servo;
  import abq_pkg::*;
  import servo_expect_pkg::*;

  localparam real CLOCK_PS = 2604.1666667;
  localparam real FINE_PS = CLOCK_PS / 4096.0;
  localparam real SLOT_U = 629.1456;
  localparam longint unsigned TICK_U = 4096;
  localparam longint unsigned START_CYCLES = 400;
  localparam real SLIP_PS = 200.0;
  localparam logic signed [63:0] PHI_LIMIT = 64'sh0000_8000_0000_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic bench_rst_n = 1'b0;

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

  // Test settings
  string test_name;
  int unsigned bw_hz;
  real ppm;
  int unsigned length_us;
  real jitter_ps;
  int unsigned miss_pm;
  int unsigned lock_win_u;
  int unsigned holdover;
  int unsigned photon_shift;
  int unsigned photon_count;
  real photon_ps;
  real step_ps;
  int unsigned dropout_at_us;
  int unsigned dropout_us;
  bit use_handoff;
  bit expect_loss;
  int unsigned watchdog_cycles;
  int unsigned reset_at_us;
  int unsigned reset_cycles;
  int unsigned settle_us;
  int unsigned restart_at_us;
  int unsigned handoff_at_us;
  int unsigned handoff_age;
  longint unsigned origin;
  longint unsigned origin_cycles;
  int unsigned resets_done;
  longint unsigned reset_end_cycle;
  longint unsigned first_after_reset;

  // Second pilot settings and observations
  bit has_b;
  real b_offset_ns;
  real b_offset_u;
  int unsigned b_miss_pm;
  real b_step_ps;
  int unsigned b_step_us;
  int unsigned a_stop_us;
  int unsigned b_drop_at_us;
  int unsigned b_drop_us;
  int unsigned request_at_us;
  int unsigned early_request_us;
  int unsigned expect_switches;
  int unsigned expect_refused;
  int unsigned expect_active;
  int unsigned max_standby_miss;
  real ref_shift_u;
  int unsigned regrids;
  int unsigned refused_pulses;
  int unsigned switch_pulses;
  int unsigned load_pulses;
  int unsigned qualified_seen;
  int unsigned absent_after_qualified;
  int unsigned restarts_seen;
  int unsigned coast_seen;
  standby_state_e standby_last;

  // Pilot bursts and the gain sweep
  int unsigned burst_events;
  int unsigned burst_at_us;
  int unsigned burst_every;
  int unsigned bursts;
  int unsigned bursts_sent;
  real burst_ps;
  int unsigned dropped;
  longint unsigned gear_bw[$];
  int unsigned gain_changes;
  logic [31:0] kp_last;
  logic [31:0] ki_last;

  // Light of the photon tests: a rate of 0 sends four photons per pilot
  // period at fixed slots; a gap stops the light, which comes back at
  // photon_after_ps
  real photon_rate_m;
  real light_phase;
  real light_spread_ps;
  int unsigned light_gap_at_us;
  int unsigned light_gap_us;
  real photon_after_ps;
  real max_photon_step_ps;
  real photon_step_worst;
  logic signed [31:0] photon_offset_last;

  // Model of the transmitter
  real slot_true;
  real pilot_true;
  real first_pilot;
  longint unsigned cycle;
  longint unsigned generated;
  longint unsigned step_pilot;

  typedef struct {
    longint unsigned t;
    int unsigned input_id;
  } stim_t;

  stim_t pending[$];
  int unsigned noise_sent;
  int unsigned photons_sent;

  // Measurements
  longint unsigned lock_cycle;
  bit lock_seen;
  int unsigned lost_pulses;
  int unsigned gained_pulses;
  int unsigned epochs_closed;
  int unsigned epochs_open;
  longint signed grid_offset;
  bit grid_known;
  int unsigned slips;
  real error_sum;
  real error_square;
  real error_peak;
  real freq_sum;
  real freq_mean;
  int unsigned error_count;
  int unsigned step_count;
  int unsigned step_at_us;
  real first_rms;
  real first_peak;
  int unsigned first_count;
  bit pull_in_after_loss;
  bit coast_after_loss;
  real step_worst;
  int unsigned residual_count;
  real residual_sum;
  int unsigned errors;

  function automatic real gaussian();
    real sum = 0.0;
    for (int index = 0; index < 12; index++) begin
      sum += real'($urandom) / 4294967296.0;
    end
    return sum - 6.0;
  endfunction

  task automatic fail(input string text);
    errors++;
    $error("%s", text);
  endtask

  function automatic real cycle_us(input longint unsigned count);
    return real'(count) * CLOCK_PS * 1.0e-6;
  endfunction

  // Light offset from the true slot grid at a time after the first pilot
  function automatic real light_offset(input real at_us);
    if (light_gap_us != 0 && at_us >= real'(light_gap_at_us + light_gap_us)) begin
      return photon_after_ps;
    end
    return photon_ps;
  endfunction

  // True time of slot 0 of pilot period k, including the phase step
  function automatic real pilot_time(input longint unsigned k);
    real t = first_pilot + real'(k) * pilot_true;
    if (step_ps != 0.0 && k >= step_pilot) begin
      t += step_ps / FINE_PS;
    end
    return t;
  endfunction

  // Stimulus of one pilot period, in time order
  task automatic generate_period(input longint unsigned k);
    stim_t items[$];
    real base = pilot_time(k);
    real at_us = (base - first_pilot) * FINE_PS * 1.0e-6;
    bit in_dropout = dropout_us != 0 && at_us >= real'(dropout_at_us)
        && at_us < real'(dropout_at_us + dropout_us);
    stim_t item;

    bit a_stopped = a_stop_us != 0 && at_us >= real'(a_stop_us);
    if (!in_dropout && !a_stopped && $urandom_range(999) >= miss_pm) begin
      item.t = longint'(base + jitter_ps / FINE_PS * gaussian());
      item.input_id = PILOT_INPUT;
      items.push_back(item);
    end
    if (has_b && $urandom_range(999) >= b_miss_pm && !(b_drop_us != 0
        && at_us >= real'(b_drop_at_us) && at_us < real'(b_drop_at_us + b_drop_us))) begin
      real b_shift = b_offset_u;
      if (b_step_us != 0 && at_us >= real'(b_step_us)) b_shift += b_step_ps / FINE_PS;
      item.t = longint'(base + b_shift + jitter_ps / FINE_PS * gaussian());
      item.input_id = PILOT_B_INPUT;
      items.push_back(item);
    end
    if (burst_events != 0 && at_us >= real'(burst_at_us) && bursts_sent < bursts
        && k % longint'(burst_every) == 0) begin
      // Burst of the active pilot's input behind the pilot, outside LOCK_WIN
      for (int index = 0; index < burst_events; index++) begin
        item.t = longint'(base + burst_ps / FINE_PS + real'(index));
        item.input_id = PILOT_INPUT;
        items.push_back(item);
      end
      bursts_sent++;
    end
    if (in_dropout && $urandom_range(9) == 0) begin
      // Noise pulse 3 to 20 ns off the old epoch, inside the pull-in window
      real shift = (3000.0 + 17000.0 * real'($urandom_range(1000)) / 1000.0) / FINE_PS;
      item.t = longint'($urandom_range(1) ? base + shift : base - shift);
      item.input_id = PILOT_INPUT;
      items.push_back(item);
      noise_sent++;
    end
    if (photon_ps != 0.0 && photon_rate_m == 0.0) begin
      for (int photon = 0; photon < 4; photon++) begin
        int unsigned slot = 60 + photon * 32 + $urandom_range(31);
        item.t = longint'(base + real'(slot) * slot_true + photon_ps / FINE_PS
            + light_spread_ps / FINE_PS * gaussian());
        item.input_id = 0;
        items.push_back(item);
        photons_sent++;
      end
    end
    if (photon_ps != 0.0 && photon_rate_m != 0.0 && !(light_gap_us != 0
        && at_us >= real'(light_gap_at_us) && at_us < real'(light_gap_at_us + light_gap_us))) begin
      // Photons spread over the eight inputs, slots 1 to 254 keep them
      // inside their pilot period
      real expected = photon_rate_m * pilot_true * FINE_PS * 1.0e-6;
      int unsigned photons = int'($floor(expected));
      if (real'($urandom) / 4294967296.0 < expected - $floor(expected)) photons++;
      for (int photon = 0; photon < int'(photons); photon++) begin
        int unsigned slot = $urandom_range(254, 1);
        item.t = longint'(base + (real'(slot) + light_phase) * slot_true
            + light_offset(at_us) / FINE_PS + light_spread_ps / FINE_PS * gaussian());
        item.input_id = photon % 8;
        items.push_back(item);
        photons_sent++;
      end
    end
    items.sort(x) with (x.t);
    foreach (items[index]) pending.push_back(items[index]);
  endtask

  // Merge stand-in: events below the cycle's stream time, two per cycle,
  // nothing in the cycle after the slot map held the lanes
  longint unsigned now_u;
  int unsigned sent;
  always @(posedge clk) begin
    if (!bench_rst_n) begin
      lanes.valid <= '0;
      lanes.watermark <= '0;
      cycle <= 0;
    end else begin
      sent = 0;
      cycle <= cycle + 1;
      now_u = cycle * TICK_U;
      while (real'(generated) * pilot_true + first_pilot < real'(now_u) + 4.0 * pilot_true) begin
        generate_period(generated);
        generated++;
      end
      lanes.valid <= '0;
      if (lanes.ready) begin
        while (sent < LANES && pending.size() != 0 && pending[0].t < now_u) begin
          lanes.valid[sent] <= 1'b1;
          lanes.lane[sent].input_id <= INPUT_W'(pending[0].input_id);
          lanes.lane[sent].time_stamp <= TIME_W'(pending[0].t + origin);
          lanes.lane[sent].code <= 8'd96;
          lanes.lane[sent].gap <= '1;
          void'(pending.pop_front());
          sent++;
        end
        lanes.watermark <= TIME_W'((pending.size() != 0 && pending[0].t < now_u ? pending[0].t : now_u)
            + origin);
      end
    end
  end

  // Epoch monitor: each epoch against the nearest true slot-0 time
  real e_u;
  longint signed k;
  real error_ps;
  real light_ps;
  real since_lock;
  real deviation;
  int unsigned step_index;
  real expected;
  real difference;
  bit step_skipped;
  always @(posedge clk) begin
    if (rst_n && epoch.publish && !servo_ctl.closed_loop) begin
      epochs_open++;
      if (epoch.bundle.state != SERVO_OPEN_LOOP) fail("open-loop epoch with a closed-loop state");
    end
    if (rst_n && epoch.publish && servo_ctl.closed_loop) begin
      e_u = real'(TIME_W'(epoch.bundle.epoch - TIME_W'(origin))) + real'(epoch.bundle.epoch_frac)
          / 4194304.0;
      k = longint'((e_u - ref_shift_u - first_pilot) / pilot_true);
      error_ps = (e_u - ref_shift_u - pilot_time(longint'(k < 0 ? 0 : k))) * FINE_PS;
      epochs_closed++;
      if (resets_done != 0 && first_after_reset == 0) first_after_reset = cycle;
      // The relock test measures the first lock up to its step and the
      // relock from PILOT_LOCK on. The epochs between the step and the lock
      // loss stay on the old grid, as they must, and are left out.
      step_skipped = test_name == "relock" && k >= longint'(step_pilot) && lost_pulses == 0;
      if (lock_seen && !step_skipped) begin
        since_lock = cycle_us(cycle - lock_cycle);
        if (!grid_known) begin
          grid_known  = 1'b1;
          grid_offset = k - longint'(epochs_closed);
        end else if (k - longint'(epochs_closed) != grid_offset) begin
          slips++;
          grid_offset = k - longint'(epochs_closed);
          if (slips <= 3) $display("servo: epoch %0d skipped a pilot period", epochs_closed);
        end
        light_ps = light_offset((e_u - first_pilot) * FINE_PS * 1.0e-6);
        if (error_ps - light_ps > SLIP_PS || error_ps - light_ps < -SLIP_PS) begin
          slips++;
          if (slips <= 3) $display("servo: epoch %0d is %.1f ps off", epochs_closed, error_ps);
        end
        if (since_lock >= real'(settle_us) && (step_ps == 0.0 || test_name == "relock")) begin
          deviation = error_ps - light_ps;
          if ($test$plusargs("trace") && epochs_closed % 500 == 0) begin
            $display("servo: %.3f us epoch error %.2f ps", cycle_us(cycle) - cycle_us(START_CYCLES),
                     deviation);
          end
          error_sum += deviation;
          error_square += deviation * deviation;
          if (deviation > error_peak) error_peak = deviation;
          if (-deviation > error_peak) error_peak = -deviation;
          error_count++;
          freq_sum += real'(servo_ctl.freq_ppb);
        end
        if (step_ps != 0.0 && k >= longint'(step_pilot)) begin
          step_index = int'(k - longint'(step_pilot));
          error_ps   = (e_u - first_pilot - real'(k) * pilot_true) * FINE_PS;
          if (step_index < STEP_PILOTS) begin
            expected = step_ps * (bw_hz == 10000 ? STEP_10000[step_index]
                : bw_hz == 1000 ? STEP_1000[step_index] : STEP_100[step_index]);
            difference = error_ps - expected;
            if (difference < 0.0) difference = -difference;
            if (difference > step_worst) step_worst = difference;
            step_count++;
          end
        end
      end
    end
  end

  // Second pilot events. A rebase or a recovery onto pilot B moves the grid
  // to pilot B's edges, and tracking is measured again from the next lock.
  always @(posedge clk) begin
    if (rst_n) begin
      if (servo_ctl.switch_refused_pulse) refused_pulses++;
      if (servo_ctl.switch_pulse) switch_pulses++;
      if (servo_ctl.pilot_active_load) load_pulses++;
      if (servo_ctl.state == SERVO_COAST) coast_seen++;
      if (servo_ctl.standby_state == STANDBY_QUALIFIED && standby_last != STANDBY_QUALIFIED) begin
        qualified_seen++;
      end
      if (servo_ctl.standby_state == STANDBY_ABSENT && standby_last == STANDBY_QUALIFIED
          && servo_ctl.state inside {SERVO_LOCKED, SERVO_HOLDOVER} && !servo_ctl.switch_pulse
          && switch_pulses == 0) begin
        absent_after_qualified++;
      end
      if ($test$plusargs("trace") && (servo_ctl.standby_state != standby_last || servo_ctl.switch_pulse
          || servo_ctl.switch_refused_pulse || servo_ctl.pilot_active_load || epoch.restart
          || servo_ctl.lock_lost_pulse || servo_ctl.lock_gained_pulse)) begin
        $display("servo: %.3f us state %s standby %s active %0d switch %0d refused %0d load %0d restart %0d offsets %0d %0d",
                 cycle_us(cycle) - cycle_us(START_CYCLES), servo_ctl.state.name(),
                 servo_ctl.standby_state.name(), servo_ctl.pilot_active, servo_ctl.switch_pulse,
                 servo_ctl.switch_refused_pulse, servo_ctl.pilot_active_load, epoch.restart,
                 servo_ctl.offset_a, servo_ctl.offset_b);
      end
      standby_last = servo_ctl.standby_state;
      if (epoch.restart && lock_seen || servo_ctl.pilot_active_load
          && servo_ctl.state == SERVO_PULL_IN && coast_seen != 0) begin
        restarts_seen += epoch.restart;
        regrids++;
        ref_shift_u = servo_ctl.pilot_active ? b_offset_u + (b_step_us != 0 ? b_step_ps / FINE_PS : 0.0)
            : 0.0;
        lock_seen  = 1'b0;
        grid_known = 1'b0;
        error_sum = 0.0;
        error_square = 0.0;
        error_peak = 0.0;
        error_count = 0;
        freq_sum = 0.0;
      end
    end
  end

  // Lock events and residuals. The relock test keeps the figures of the
  // first lock and measures again from the relock.
  always @(posedge clk) begin
    if (rst_n) begin
      if (servo_ctl.lock_gained_pulse) gained_pulses++;
      if (servo_ctl.lock_lost_pulse) lost_pulses++;
      if (test_name == "relock" && servo_ctl.lock_lost_pulse && lost_pulses == 1) begin
        first_rms = tracking_rms();
        first_peak = error_peak;
        first_count = error_count;
        lock_seen = 1'b0;
        grid_known = 1'b0;
        error_sum = 0.0;
        error_square = 0.0;
        error_peak = 0.0;
        error_count = 0;
        freq_sum = 0.0;
      end
      if (lost_pulses != 0 && !lock_seen) begin
        if (servo_ctl.state == SERVO_PULL_IN) pull_in_after_loss = 1'b1;
        if (servo_ctl.state == SERVO_COAST) coast_after_loss = 1'b1;
      end
      if (servo_ctl.locked && !lock_seen) begin
        lock_seen  = 1'b1;
        lock_cycle = cycle;
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (resid.valid[lane]) begin
          residual_sum += real'($signed(resid.residual[lane]));
          residual_count++;
        end
      end
    end
  end

  // Largest single step of the photon offset
  real photon_step_ps;
  always @(posedge clk) begin
    if (!rst_n) begin
      photon_offset_last = '0;
    end else begin
      photon_step_ps = real'(u_servo.u_photon.offset - photon_offset_last) / 65536.0 * FINE_PS;
      if (magnitude(photon_step_ps) > photon_step_worst) photon_step_worst = magnitude(photon_step_ps);
      photon_offset_last = u_servo.u_photon.offset;
    end
  end

  // Events dropped at a full queue of the active pilot
  always @(posedge clk) begin
    if (rst_n) dropped += u_servo.u_loop.drop_count;
  end

  // Gains in use against the formulas, at every change of the pair. The
  // gain unit computes the gains of BW_HZ after reset, before the loop
  // starts, and then follows the gear.
  function automatic logic [31:0] kp_of(input longint unsigned bw);
    return 32'((bw * 64'd256114764) >> 16);
  endfunction

  function automatic logic [31:0] ki_of(input longint unsigned bw);
    return 32'((bw * bw * 64'd29829) >> 16);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      kp_last = '0;
      ki_last = '0;
    end else if (test_name == "gains"
        && (u_servo.u_loop.kp != kp_last || u_servo.u_loop.ki != ki_last)) begin
      kp_last = u_servo.u_loop.kp;
      ki_last = u_servo.u_loop.ki;
      gain_changes++;
      if (gear_bw.size() == 0) begin
        fail($sformatf("gains changed to Kp %0d Ki %0d with no bandwidth change", kp_last, ki_last));
      end else begin
        if (kp_last != kp_of(gear_bw[0]) || ki_last != ki_of(gear_bw[0])) begin
          fail($sformatf("gains Kp %0d Ki %0d for %0d Hz, expected %0d and %0d", kp_last, ki_last,
                         gear_bw[0], kp_of(gear_bw[0]), ki_of(gear_bw[0])));
        end
        void'(gear_bw.pop_front());
      end
    end
  end

  // Watchdog
  initial begin
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 5_000_000;
    repeat (watchdog_cycles) @(posedge clk);
    $fatal(1, "watchdog: test ran past %0d cycles", watchdog_cycles);
  end

  // Register values
  initial begin
    slot_ctl.run = 1'b1;
    slot_ctl.len_pilots_m1 = 8'd255;
    slot_ctl.marker_len = '0;
    slot_ctl.gate_start = 12'd3584;
    slot_ctl.gate_end = 12'd512;
    begin
      int unsigned gate;
      if ($value$plusargs("gate_start=%d", gate)) slot_ctl.gate_start = 12'(gate);
      if ($value$plusargs("gate_end=%d", gate)) slot_ctl.gate_end = 12'(gate);
    end
    slot_ctl.ap_window = '0;
    slot_ctl.sift = '0;
    slot_ctl.config_write = 1'b0;
    slot_ctl.decoy = DECOY_CFG_RESET;
    slot_ctl.decoy_write = 1'b0;
    slot_ctl.offset_arm = 1'b0;
    slot_ctl.offset = '0;
    offset.arm = 1'b0;
    offset.offset = '0;
    servo_ctl.span_ppm = 8'd25;
    servo_ctl.dwell_us = 8'd100;
    servo_ctl.acq_start = 1'b0;
    servo_ctl.acq_abort = 1'b0;
    servo_ctl.acq_ratio = 8'h30;
    servo_ctl.acq_min_peak = 16'd16;
    servo_ctl.acq_template = '0;
    servo_ctl.restart = 1'b0;
    servo_ctl.dco_shift = 5'd8;
    servo_ctl.period = PERIOD_NOMINAL;
    servo_ctl.pilot_select = 1'b0;
    servo_ctl.protect = 1'b0;
    servo_ctl.auto_switch = 1'b1;
    servo_ctl.switch_request = 1'b0;
    servo_ctl.switch_misses = 8'd4;
    servo_ctl.qualify_n = 16'd256;
    servo_ctl.avg_log2 = 4'd8;
    handoff.pilot_b = 1'b0;
    handoff.valid = 1'b0;
    handoff.epoch = '0;
    handoff.epoch_frac = '0;
    handoff.period = '0;
  end

  function automatic real magnitude(input real value);
    return value < 0.0 ? -value : value;
  endfunction

  function automatic real tracking_rms();
    return error_count == 0 ? 0.0 : $sqrt(error_square / real'(error_count));
  endfunction

  initial begin
    real rms;
    real lock_us;
    real relock_us;
    real expected_rms;
    real residual_mean;
    real phi_u;
    real offset_u;
    real phi_expected;
    logic [63:0] freq_now;
    logic [63:0] freq_limit;
    logic signed [63:0] phi_now;
    longint unsigned sweep[27];
    int unsigned sweep_checked;
    int unsigned outlier_base;
    if (!$value$plusargs("test=%s", test_name)) test_name = "track";
    if (!$value$plusargs("bw=%d", bw_hz)) bw_hz = 1000;
    if (!$value$plusargs("ppm=%f", ppm)) ppm = 20.0;
    if (!$value$plusargs("length_us=%d", length_us)) length_us = 1000;
    if (!$value$plusargs("jitter_ps=%f", jitter_ps)) jitter_ps = 30.0;
    if (!$value$plusargs("miss_pm=%d", miss_pm)) miss_pm = 10;
    if (!$value$plusargs("lock_win=%d", lock_win_u)) lock_win_u = 236;
    if (!$value$plusargs("holdover=%d", holdover)) holdover = 4096;
    if (!$value$plusargs("photon_shift=%d", photon_shift)) photon_shift = 13;
    if (!$value$plusargs("photon_ps=%f", photon_ps)) photon_ps = 0.0;
    if (!$value$plusargs("photon_count=%d", photon_count)) photon_count = 1024;
    if (!$value$plusargs("photon_rate_m=%f", photon_rate_m)) photon_rate_m = 0.0;
    if (!$value$plusargs("light_phase=%f", light_phase)) light_phase = 0.0;
    if (!$value$plusargs("light_spread_ps=%f", light_spread_ps)) light_spread_ps = 10.0;
    if (!$value$plusargs("light_gap_at_us=%d", light_gap_at_us)) light_gap_at_us = 0;
    if (!$value$plusargs("light_gap_us=%d", light_gap_us)) light_gap_us = 0;
    if (!$value$plusargs("photon_after_ps=%f", photon_after_ps)) photon_after_ps = photon_ps;
    if (!$value$plusargs("max_photon_step_ps=%f", max_photon_step_ps)) max_photon_step_ps = 0.0;
    if (!$value$plusargs("step_ps=%f", step_ps)) step_ps = 0.0;
    if (!$value$plusargs("step_at_us=%d", step_at_us)) step_at_us = 0;
    if (!$value$plusargs("dropout_at_us=%d", dropout_at_us)) dropout_at_us = 400;
    if (!$value$plusargs("dropout_us=%d", dropout_us)) dropout_us = 0;
    if (!$value$plusargs("reset_at_us=%d", reset_at_us)) reset_at_us = 0;
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 0;
    if (!$value$plusargs("restart_at_us=%d", restart_at_us)) restart_at_us = 0;
    if (!$value$plusargs("handoff_at_us=%d", handoff_at_us)) handoff_at_us = 0;
    if (!$value$plusargs("handoff_age=%d", handoff_age)) handoff_age = 3;
    if (!$value$plusargs("origin_cycles=%d", origin_cycles)) origin_cycles = 0;
    if (!$value$plusargs("settle_us=%d", settle_us)) settle_us = 100;
    has_b = $value$plusargs("b_offset_ns=%f", b_offset_ns);
    if (!has_b) b_offset_ns = 0.0;
    b_offset_u = b_offset_ns * 1000.0 / FINE_PS;
    if (!$value$plusargs("b_miss_pm=%d", b_miss_pm)) b_miss_pm = 10;
    if (!$value$plusargs("b_step_ps=%f", b_step_ps)) b_step_ps = 0.0;
    if (!$value$plusargs("b_step_us=%d", b_step_us)) b_step_us = 0;
    if (!$value$plusargs("a_stop_us=%d", a_stop_us)) a_stop_us = 0;
    if (!$value$plusargs("b_drop_at_us=%d", b_drop_at_us)) b_drop_at_us = 0;
    if (!$value$plusargs("b_drop_us=%d", b_drop_us)) b_drop_us = 0;
    if (!$value$plusargs("request_at_us=%d", request_at_us)) request_at_us = 0;
    if (!$value$plusargs("early_request_us=%d", early_request_us)) early_request_us = 0;
    if (!$value$plusargs("switches=%d", expect_switches)) expect_switches = 0;
    if (!$value$plusargs("refused=%d", expect_refused)) expect_refused = 0;
    if (!$value$plusargs("active=%d", expect_active)) expect_active = 0;
    if (!$value$plusargs("burst_events=%d", burst_events)) burst_events = 0;
    if (!$value$plusargs("burst_at_us=%d", burst_at_us)) burst_at_us = 400;
    if (!$value$plusargs("burst_every=%d", burst_every)) burst_every = 8;
    if (!$value$plusargs("bursts=%d", bursts)) bursts = 16;
    if (!$value$plusargs("burst_ps=%f", burst_ps)) burst_ps = 400.0;
    begin
      int unsigned value;
      servo_ctl.protect = $test$plusargs("protect");
      servo_ctl.auto_switch = !$test$plusargs("manual_only");
      if ($value$plusargs("qualify_n=%d", value)) servo_ctl.qualify_n = 16'(value);
      if ($value$plusargs("avg_log2=%d", value)) servo_ctl.avg_log2 = 4'(value);
      if ($value$plusargs("switch_misses=%d", value)) servo_ctl.switch_misses = 8'(value);
    end
    // A start or a hand-off on pilot B puts the grid on pilot B's edges
    servo_ctl.pilot_select = $test$plusargs("select_b");
    ref_shift_u = $test$plusargs("select_b") || $test$plusargs("handoff_b") ? b_offset_u : 0.0;
    origin = origin_cycles * TICK_U;
    use_handoff = $test$plusargs("handoff");
    expect_loss = $test$plusargs("expect_loss");

    slot_true = SLOT_U * (1.0 + ppm * 1.0e-6);
    pilot_true = 256.0 * slot_true;
    first_pilot = real'(START_CYCLES * TICK_U) + 1234.5;
    step_pilot = 64'h7fff_ffff_ffff_ffff;
    if (step_at_us != 0) begin
      step_pilot = longint'($ceil(real'(step_at_us) * 1.0e6 / FINE_PS / pilot_true));
    end
    generated = 0;

    servo_ctl.bw_hz = 16'(bw_hz);

    // Gear schedule: BW_HZ after reset, the pull-in bandwidth, then the
    // halving stages down to BW_HZ
    if (test_name == "gains") begin
      longint unsigned gear = bw_hz > 8000 ? bw_hz : 8000;
      gear_bw.push_back(bw_hz);
      if (gear != bw_hz) gear_bw.push_back(gear);
      while (gear != bw_hz) begin
        gear = gear >> 1 > bw_hz ? gear >> 1 : bw_hz;
        gear_bw.push_back(gear);
      end
      sweep = '{1, 65535, 2, 3, 32768, 5, 99, 32767, 100, 255, 256, 1001, 3001, 4095, 4096, 7999,
                8000, 8001, 10000, 12345, 0, 0, 0, 0, 0, 0, 1000};
      for (int index = 20; index < 26; index++) sweep[index] = $urandom_range(65535, 1);
    end
    servo_ctl.holdover_pilots = 16'(holdover);
    servo_ctl.closed_loop = test_name != "mode";
    servo_ctl.lock_n = 8'd64;
    servo_ctl.settle_limit = 8'd12;
    servo_ctl.lock_win = 16'(lock_win_u);
    servo_ctl.photon_count = photon_ps != 0.0 ? 16'(photon_count) : 16'd0;
    servo_ctl.photon_shift = 8'(photon_shift);

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    bench_rst_n <= 1'b1;

    if (use_handoff) begin
      // Acquisition result: an epoch handoff_age pilots back, 30 ps off, and
      // the period 0.0625 ppm off
      real seed_epoch;
      real seed_period;
      longint unsigned seed_pilot;
      while (real'(cycle * TICK_U) < first_pilot + 5.0 * pilot_true || cycle_us(
          cycle
      ) < real'(handoff_at_us) + cycle_us(
          START_CYCLES
      )) begin
        @(posedge clk);
      end
      @(posedge clk);
      seed_pilot = longint'($floor((real'(cycle * TICK_U) - first_pilot) / pilot_true)) -
          longint'(handoff_age);
      seed_epoch = pilot_time(seed_pilot) + 30.0 / FINE_PS + ref_shift_u;
      seed_period = slot_true * (1.0 + 0.0625e-6) * 4194304.0;
      handoff.epoch <= TIME_W'(longint'($floor(seed_epoch)) + origin);
      handoff.epoch_frac <= EPOCH_FRAC_W'(longint'((seed_epoch - $floor(seed_epoch)) * 4194304.0));
      handoff.period <= PERIOD_W'(longint'(seed_period));
      handoff.pilot_b <= $test$plusargs("handoff_b");
      handoff.valid <= 1'b1;
      @(posedge clk);
      handoff.valid <= 1'b0;
      if (handoff_at_us != 0) begin
        while (servo_ctl.locked) @(posedge clk);
        lock_seen  = 1'b0;
        grid_known = 1'b0;
        resets_done++;
      end
    end

    if (step_ps != 0.0 && step_at_us == 0) begin
      while (!lock_seen || cycle_us(cycle - lock_cycle) < 200.0) @(posedge clk);
      step_pilot = longint'((real'(cycle * TICK_U) - first_pilot) / pilot_true) + 20;
    end

    if (reset_at_us != 0 || restart_at_us != 0) begin
      // Mid-traffic reset or restart; a reset ends just before a pilot
      // reaches the lanes, so the pilot lands in the first cycle after it
      longint unsigned next_pilot;
      while (cycle_us(
          cycle
      ) < real'(reset_at_us + restart_at_us) + cycle_us(
          START_CYCLES
      )) begin
        @(posedge clk);
      end
      if (reset_at_us != 0 && reset_cycles != 0) begin
        // A reset of exactly reset_cycles cycles, placed so that it too ends
        // just before a pilot
        next_pilot =
            longint'((real'((cycle + reset_cycles) * TICK_U) - first_pilot) / pilot_true) + 1;
        while (real'((cycle + reset_cycles + 2) * TICK_U) <= pilot_time(next_pilot)) @(posedge clk);
        rst_n <= 1'b0;
        repeat (reset_cycles) @(posedge clk);
        rst_n <= 1'b1;
        reset_end_cycle = cycle + 1;
      end else if (reset_at_us != 0) begin
        rst_n <= 1'b0;
        repeat (20) @(posedge clk);
        next_pilot = longint'((real'(cycle * TICK_U) - first_pilot) / pilot_true) + 1;
        while (real'((cycle + 2) * TICK_U) <= pilot_time(next_pilot)) @(posedge clk);
        rst_n <= 1'b1;
        reset_end_cycle = cycle + 1;
      end else begin
        // A restart also takes a new CLOSED_LOOP
        servo_ctl.closed_loop <= 1'b1;
        servo_ctl.restart <= 1'b1;
        @(posedge clk);
        servo_ctl.restart <= 1'b0;
        reset_end_cycle = cycle + 1;
      end
      while (servo_ctl.locked) @(posedge clk);
      lock_seen  = 1'b0;
      grid_known = 1'b0;
      resets_done++;
    end

    if (early_request_us != 0 || request_at_us != 0) begin
      if (early_request_us != 0) begin
        while (cycle_us(cycle) < real'(early_request_us) + cycle_us(START_CYCLES)) @(posedge clk);
        servo_ctl.switch_request <= 1'b1;
        @(posedge clk);
        servo_ctl.switch_request <= 1'b0;
      end
      if (request_at_us != 0) begin
        while (cycle_us(cycle) < real'(request_at_us) + cycle_us(START_CYCLES)) @(posedge clk);
        servo_ctl.switch_request <= 1'b1;
        @(posedge clk);
        servo_ctl.switch_request <= 1'b0;
      end
    end

    if (test_name == "burst") begin
      while (cycle_us(cycle) < real'(burst_at_us) - 5.0 + cycle_us(START_CYCLES)) @(posedge clk);
      if (!servo_ctl.locked) fail("not locked before the bursts");
      outlier_base = servo_ctl.outlier_count;
    end

    if (test_name == "gains") begin
      // Wait for the gear to reach BW_HZ, then step BW_HZ through the sweep
      while (gear_bw.size() != 0) @(posedge clk);
      foreach (sweep[index]) begin
        if (sweep[index] == longint'(servo_ctl.bw_hz)) continue;
        gear_bw.push_back(sweep[index]);
        servo_ctl.bw_hz <= 16'(sweep[index]);
        repeat (300) @(posedge clk);
        if (gear_bw.size() != 0) fail($sformatf("no gains for %0d Hz", sweep[index]));
        gear_bw.delete();
        sweep_checked++;
      end
    end

    while (cycle_us(cycle) < real'(length_us) + cycle_us(START_CYCLES)) @(posedge clk);
    @(posedge clk);

    rms = tracking_rms();
    freq_mean = error_count == 0 ? 0.0 : freq_sum / real'(error_count);
    lock_us = lock_seen ? cycle_us(lock_cycle) - (first_pilot / real'(TICK_U)) * CLOCK_PS * 1.0e-6 :
        -1.0;
    $display("FIGURE servo_%0d rms_ps=%.2f peak_ps=%.2f lock_us=%.1f", bw_hz, rms, error_peak,
             lock_us);
    if (test_name == "relock") begin
      relock_us = cycle_us(lock_cycle) - pilot_time(step_pilot) / real'(TICK_U) * CLOCK_PS * 1.0e-6;
      $display("FIGURE servo_relock_%0d first_rms_ps=%.2f first_peak_ps=%.2f relock_us=%.1f",
               bw_hz, first_rms, first_peak, relock_us);
    end
    $display("servo: test %s epochs %0d miss %0d outlier %0d loss %0d freq_ppb %0d (mean %.1f)",
             test_name, epochs_closed, servo_ctl.miss_count, servo_ctl.outlier_count,
             servo_ctl.lock_loss_count, servo_ctl.freq_ppb, freq_mean);

    // Common checks
    if (test_name != "saturate") begin
      if (!lock_seen) fail("no lock");
      if (lock_seen && lock_us > 1500.0) fail($sformatf("lock took %.1f us", lock_us));
      if (gained_pulses == 0) fail("no lock-gained pulse");
    end

    case (test_name)
      "track": begin
        if (rms > 5.0) fail($sformatf("tracking %.2f ps RMS", rms));
        if (error_peak > 25.0) fail($sformatf("tracking %.2f ps peak", error_peak));
        if (error_count < 100) fail("too few epochs measured");
        if (lost_pulses != 0) fail("lock lost while tracking");
        if (magnitude(freq_mean + ppm * 1000.0) > 50.0) begin
          fail($sformatf("FREQ_PPB %.1f on average for %.1f ppm", freq_mean, ppm));
        end
      end
      "noise": begin
        expected_rms = jitter_ps * (bw_hz == 10000 ? NOISE_GAIN_10000
            : bw_hz == 1000 ? NOISE_GAIN_1000 : NOISE_GAIN_100);
        $display("servo: noise %.2f ps RMS, transfer function gives %.2f ps", rms, expected_rms);
        if (rms > 1.3 * expected_rms + 0.3 || rms < 0.7 * expected_rms - 0.3) begin
          fail($sformatf("noise %.2f ps RMS against %.2f ps", rms, expected_rms));
        end
      end
      "step": begin
        $display("servo: step of %.1f ps, %0d epochs, worst difference %.2f ps", step_ps,
                 step_count, step_worst);
        if (step_count < STEP_PILOTS - 64) fail("step response too short");
        if (step_worst > 1.5 + 0.03 * step_ps) begin
          fail($sformatf("step response off by %.2f ps", step_worst));
        end
      end
      "dropout": begin
        if (noise_sent == 0) fail("no noise pulses sent");
        if (servo_ctl.miss_count < dropout_us * 9) fail("dropout not counted as missing pilots");
        if (expect_loss) begin
          if (servo_ctl.lock_loss_count != 1 || lost_pulses != 1) begin
            fail($sformatf(
                 "lock losses %0d, pulses %0d, expected one", servo_ctl.lock_loss_count, lost_pulses
                 ));
          end
        end else begin
          if (lost_pulses != 0 || servo_ctl.lock_loss_count != 0) fail("lock lost in the dropout");
          if (servo_ctl.outlier_count == 0) fail("noise pulses not counted as outliers");
          if (error_peak > 25.0) fail($sformatf("%.2f ps peak across the dropout", error_peak));
          if (!servo_ctl.locked) fail("not locked after the dropout");
        end
      end
      "photon": begin
        residual_mean = residual_count == 0 ? 0.0 : residual_sum / real'(residual_count);
        phi_u = real'(u_servo.u_loop.phi) / 4294967296.0;
        offset_u = real'(u_servo.u_photon.offset) / 65536.0;
        $display("servo: photon offset %.2f ps, phi %.2f ps, residual mean %.2f",
                 offset_u * FINE_PS, phi_u * FINE_PS, residual_mean);
        $display("servo: largest step of the photon offset %.2f ps", photon_step_worst);
        if (magnitude(offset_u * FINE_PS - light_offset(real'(length_us))) > 5.0) begin
          fail("photon offset not taken up");
        end
        if (max_photon_step_ps != 0.0 && photon_step_worst > max_photon_step_ps) begin
          fail($sformatf("photon offset stepped by %.2f ps", photon_step_worst));
        end
        if ($test$plusargs("figures")) begin
          if (rms > 5.0) fail($sformatf("tracking %.2f ps RMS", rms));
          if (error_peak > 25.0) fail($sformatf("tracking %.2f ps peak", error_peak));
          if (error_count < 100) fail("too few epochs measured");
          if (lost_pulses != 0) fail("lock lost while tracking");
        end
        // In steady state phi is (Kp / Ki) times the change of F, whatever A is
        phi_expected = 256.0 * 2.0 * 0.70710678 / (2.0 * 3.14159265 * real'(bw_hz) * 102.4e-9)
            * (real'(u_servo.u_loop.freq) / 18014398509481984.0 - real'(PERIOD_NOMINAL) / 4194304.0);
        $display("servo: phi %.2f ps, from the frequency %.2f ps", phi_u * FINE_PS,
                 phi_expected * FINE_PS);
        // Each gear stage below 8 kHz changes Kp / Ki, so the relation only
        // holds for a loop that has run at one bandwidth since the restart
        if (bw_hz >= 8000 && magnitude(phi_u - phi_expected) * FINE_PS > 10.0)
          fail("phi wound up by the photon term");
        if (magnitude(freq_mean + ppm * 1000.0) > 50.0) fail("frequency biased");
      end
      "reset": begin
        if (resets_done != 1) fail("no reset or restart made");
        if (first_after_reset < reset_end_cycle + 40) begin
          fail($sformatf(
               "epoch %0d cycles after the reset, before a reciprocal can exist",
               first_after_reset - reset_end_cycle
               ));
        end
        if (rms > 5.0 || error_peak > 25.0) fail("tracking after the reset out of bounds");
        if (error_count < 100) fail("too few epochs after the reset");
      end
      "mode": begin
        if (resets_done != 1) fail("no restart made");
        if (epochs_open == 0) fail("no open-loop epochs before the restart");
        if (rms > 5.0 || error_peak > 25.0) fail("tracking after the switch out of bounds");
        if (error_count < 100) fail("too few epochs after the switch");
        if (gained_pulses != 1)
          fail($sformatf("%0d lock-gained pulses, expected 1", gained_pulses));
      end
      "restart": begin
        if (resets_done != 1) fail("no restart made");
        if (rms > 5.0 || error_peak > 25.0) fail("tracking after the restart out of bounds");
        if (error_count < 100) fail("too few epochs after the restart");
        if (gained_pulses != 2)
          fail($sformatf("%0d lock-gained pulses, expected 2", gained_pulses));
      end
      "relock": begin
        // From PILOT_LOCK on, first lock and relock, every epoch within 25 ps
        // plus one phase step and 5 ps RMS of the grid, the moved grid after
        // the step
        $display("servo: first lock %0d epochs %.2f ps RMS %.2f ps peak; relock %0d epochs %.2f ps RMS %.2f ps peak",
                 first_count, first_rms, first_peak, error_count, rms, error_peak);
        if (servo_ctl.lock_loss_count != 1 || lost_pulses != 1) begin
          fail($sformatf(
               "lock losses %0d, pulses %0d, expected one", servo_ctl.lock_loss_count, lost_pulses
               ));
        end
        if (gained_pulses != 2)
          fail($sformatf("%0d lock-gained pulses, expected 2", gained_pulses));
        if (!pull_in_after_loss) fail("no PULL_IN after the lock loss");
        if ($test$plusargs("expect_coast")) begin
          if (!coast_after_loss) fail("no COAST after the lock loss");
        end else if (servo_ctl.outlier_count < 64) begin
          fail("pilots outside LOCK_WIN not counted as outliers");
        end
        if (!servo_ctl.locked) fail("not locked again after the phase step");
        if (first_count < 100) fail("too few epochs measured in the first lock");
        if (first_rms > 5.0) fail($sformatf("first lock %.2f ps RMS", first_rms));
        if (first_peak > 25.1) fail($sformatf("first lock %.2f ps peak", first_peak));
        if (error_count < 100) fail("too few epochs measured after the relock");
        if (rms > 5.0) fail($sformatf("relock %.2f ps RMS", rms));
        if (error_peak > 25.1) fail($sformatf("relock %.2f ps peak", error_peak));
      end
      "badlock": begin
        // Every pilot after the phase step lies outside LOCK_WIN but inside
        // half a pilot period
        if (servo_ctl.lock_loss_count != 1 || lost_pulses != 1) begin
          fail($sformatf(
               "lock losses %0d, pulses %0d, expected one", servo_ctl.lock_loss_count, lost_pulses
               ));
        end
        if (servo_ctl.outlier_count < 64) fail("pilots outside LOCK_WIN not counted as outliers");
        if (gained_pulses != 2)
          fail($sformatf("%0d lock-gained pulses, expected 2", gained_pulses));
        if (!servo_ctl.locked) fail("not locked again after the phase step");
      end
      "saturate": begin
        freq_now = u_servo.u_loop.freq;
        freq_limit = ppm > 0.0 ? u_servo.u_loop.freq_high : u_servo.u_loop.freq_low;
        phi_now = u_servo.u_loop.phi;
        $display("servo: F %h (limit %h), phi %h", freq_now, freq_limit, phi_now);
        if (freq_now != freq_limit) fail("F not at its limit");
        if (phi_now != (ppm > 0.0 ? PHI_LIMIT : -PHI_LIMIT)) fail("phi not at its limit");
      end
      "pilot": begin
        // Second pilot: switches, refusals, the standby and its offset
        real offset_b_u;
        real offset_a_u;
        offset_b_u = real'(servo_ctl.offset_b) / 256.0;
        offset_a_u = real'(servo_ctl.offset_a) / 256.0;
        $display("servo: pilot %0d switches %0d refused %0d standby %s qualified %0d misses %0d offsets A %.2f ps B %.2f ps regrids %0d",
                 servo_ctl.pilot_active, servo_ctl.switch_count, refused_pulses,
                 servo_ctl.standby_state.name(), qualified_seen, servo_ctl.standby_miss_count,
                 offset_a_u * FINE_PS, offset_b_u * FINE_PS, regrids);
        if (servo_ctl.switch_count != expect_switches || switch_pulses != expect_switches) begin
          fail($sformatf("%0d switches, expected %0d", servo_ctl.switch_count, expect_switches));
        end
        if (refused_pulses != expect_refused) begin
          fail($sformatf("%0d refusals, expected %0d", refused_pulses, expect_refused));
        end
        if (servo_ctl.pilot_active != 1'(expect_active)) fail("wrong active pilot");
        if (!servo_ctl.locked) fail("not locked at the end");
        if (error_count < 100) fail("too few epochs measured");
        if (rms > 5.0) fail($sformatf("tracking %.2f ps RMS", rms));
        if (error_peak > 25.0) fail($sformatf("tracking %.2f ps peak", error_peak));
        if ($test$plusargs("expect_qualified")) begin
          if (servo_ctl.standby_state != STANDBY_QUALIFIED) fail("standby not QUALIFIED");
          if (absent_after_qualified != 0) fail("qualified standby fell back to ABSENT");
          // The standby's offset against its truth, modulo one period
          offset_b_u = servo_ctl.pilot_active ? offset_a_u + b_offset_u : offset_b_u - b_offset_u;
          offset_b_u -= real'(longint'(offset_b_u / pilot_true)) * pilot_true;
          if (magnitude(offset_b_u * FINE_PS) > 5.0)
            fail($sformatf("standby offset %.2f ps off", offset_b_u * FINE_PS));
        end
        if ($test$plusargs("expect_rebase")) begin
          if (restarts_seen != 1) fail($sformatf("%0d epoch restarts, expected 1", restarts_seen));
          if ((servo_ctl.pilot_active ? servo_ctl.offset_b : servo_ctl.offset_a) != 0) begin
            fail("active offset not 0 after the rebase");
          end
        end
        if ($test$plusargs("expect_coast")) begin
          if (coast_seen == 0) fail("never in COAST");
          if (regrids != 1 + restarts_seen) fail($sformatf("%0d recoveries, expected 1", regrids));
          if ((servo_ctl.pilot_active ? servo_ctl.offset_b : servo_ctl.offset_a) != 0) begin
            fail("recovered pilot's offset not 0");
          end
        end
        if ($value$plusargs("max_standby_miss=%d", max_standby_miss)
            && servo_ctl.standby_miss_count > max_standby_miss) begin
          fail($sformatf("%0d standby misses, at most %0d expected", servo_ctl.standby_miss_count,
                         max_standby_miss));
        end
        if (load_pulses < 1 + expect_switches) begin
          fail($sformatf("%0d active-pilot loads for %0d switches", load_pulses, expect_switches));
        end
      end
      "burst": begin
        // Every burst event counts one outlier, queued (outside LOCK_WIN)
        // or dropped at the full queue
        $display("servo: %0d bursts of %0d events, %0d dropped, outliers %0d from %0d",
                 bursts_sent, burst_events, dropped, servo_ctl.outlier_count, outlier_base);
        if (bursts_sent != bursts) fail($sformatf("%0d bursts sent of %0d", bursts_sent, bursts));
        if (dropped == 0) fail("no event dropped at a full queue");
        if (servo_ctl.outlier_count != outlier_base + bursts * burst_events) begin
          fail($sformatf("PILOT_OUTLIER rose by %0d, expected %0d",
                         servo_ctl.outlier_count - outlier_base, bursts * burst_events));
        end
        if (lost_pulses != 0 || servo_ctl.lock_loss_count != 0) fail("lock lost in the bursts");
        if (!servo_ctl.locked) fail("not locked after the bursts");
        if (rms > 5.0) fail($sformatf("tracking %.2f ps RMS", rms));
        if (error_peak > 25.0) fail($sformatf("tracking %.2f ps peak", error_peak));
      end
      "gains": begin
        $display("servo: %0d gain changes, %0d bandwidths swept", gain_changes, sweep_checked);
        if (sweep_checked < 20) fail($sformatf("only %0d bandwidths swept", sweep_checked));
        if (lost_pulses != 0) fail("lock lost in the sweep");
        if (!servo_ctl.locked) fail("not locked after the sweep");
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    if (test_name != "badlock" && slips != 0) fail($sformatf("%0d slips", slips));
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

endmodule
