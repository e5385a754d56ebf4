// Unit testbench of the pilot acquisition. The bench stands in for the merge
// and drives a pilot stream with a known period offset, phase, jitter and
// missing pilots, quantized to delay-line taps, plus data events the unit
// must ignore. The truth of the stimulus is the reference: the hand-off
// must give its frequency within a tolerance and an epoch on its pilot grid.
// +pilot=b selects pilot B, and +other=1 sends the other pilot half a period
// later and flips SELECT once the run has started.
module tb_abq_pilot_acq;
  import abq_pkg::*;

  localparam real FINE_PS = 2604.1666667 / 4096.0;
  localparam real JITTER_PS = 30.0;
  localparam real TAP_U = 4096.0 / 192.0;
  localparam real BIN_U = 161061.27 / 2048.0;
  localparam longint unsigned TIME_MASK = (64'd1 << TIME_W) - 1;
  localparam longint TICK_U = 4096;
  localparam int unsigned CYCLES_PER_US = 384;
  localparam int unsigned SETTLE = 50;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1302ps clk = !clk;

  abq_lane_if lanes ();
  abq_servo_ctl_if ctl ();
  abq_acq_handoff_if handoff ();

  logic [PERIOD_W-1:0] slot_period;

  abq_pilot_acq u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .lanes      (lanes),
      .ctl        (ctl),
      .handoff    (handoff),
      .slot_period(slot_period)
  );

  // Settings
  string test_name;
  real offset_ppb;
  real tolerance_ppb;
  real miss_rate;
  real jitter_u;
  real phase_u;
  real true_period_u;
  int unsigned dwell_us;
  int unsigned span_ppm;
  int unsigned epoch_bins;
  int unsigned watchdog_cycles;
  int unsigned abort_cycle;
  longint start_time;
  logic noise_only;
  logic echo;
  logic echo_pending;
  longint echo_time;
  logic select_b;
  logic other_pilot;
  logic next_is_echo;
  int unsigned main_input;
  int unsigned other_input;
  int unsigned min_peak;
  logic stream_on;
  int unsigned draws;
  real rms_ppb;
  string out_dir;

  // Cycle count and watchdog
  longint unsigned cycle = 0;
  int unsigned errors;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(watchdog_cycles)) begin
      $fatal(1, "watchdog: test ran past %0d cycles", watchdog_cycles);
    end
  end

  function automatic real gaussian();
    real u1;
    real u2;
    u1 = (real'($urandom) + 1.0) / 4294967297.0;
    u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * 3.14159265358979 * u2);
  endfunction

  function automatic real uniform();
    return real'($urandom) / 4294967296.0;
  endfunction

  // Pilot k lands at phase + k x period + jitter, floored to a tap
  longint stream_index;
  longint pilot_index;
  longint next_pilot;
  longint pilots_sent;

  function automatic longint quantize(input real t);
    real taps;
    taps = $floor(t / TAP_U);
    return longint'($floor(taps * TAP_U));
  endfunction

  function automatic longint draw_pilot();
    real t;
    // A second pilot half a period later, as strong as the first
    next_is_echo = echo_pending;
    if (echo_pending) begin
      echo_pending = 1'b0;
      return echo_time;
    end
    if (noise_only) begin
      t = real'(next_pilot) - true_period_u * $ln(1.0 - uniform());
      return longint'(t) > next_pilot + 2 * TICK_U ? longint'(t) : next_pilot + 2 * TICK_U;
    end
    forever begin
      pilot_index++;
      if (uniform() >= miss_rate) begin
        break;
      end
    end
    t = phase_u + real'(pilot_index) * true_period_u + jitter_u * gaussian();
    if (echo) begin
      echo_pending = 1'b1;
      echo_time = quantize(t + 0.5 * true_period_u + jitter_u * gaussian());
    end
    return quantize(t);
  endfunction

  function automatic lane_event_t make_event(input int unsigned input_id, input longint t);
    lane_event_t lane_event;
    lane_event.input_id = INPUT_W'(input_id);
    lane_event.time_stamp = TIME_W'((longint'(start_time) + t) & TIME_MASK);
    lane_event.code = CODE_W'($urandom_range(0, 191));
    lane_event.gap = GAP_W'($urandom);
    return lane_event;
  endfunction

  // Stream: in each cycle the events before the new watermark, which
  // advances one coarse period per cycle
  always @(posedge clk) begin
    longint low;
    longint high;
    lane_event_t first;
    lane_event_t other;
    int unsigned count;
    if (!stream_on) begin
      lanes.valid <= '0;
      lanes.watermark <= TIME_W'(start_time);
      stream_index <= 0;
    end else begin
      low   = (stream_index - 1) * TICK_U;
      high  = stream_index * TICK_U;
      count = 0;
      if (next_pilot < high) begin
        first = make_event(next_is_echo && other_pilot ? other_input : main_input, next_pilot);
        pilots_sent++;
        count = 1;
        if ($urandom_range(0, 3) == 0) begin
          other = make_event($urandom_range(0, 7), next_pilot + longint'($urandom_range(0, 31)));
          count = 2;
        end
        next_pilot = draw_pilot();
      end else if ($urandom_range(0, 2) == 0) begin
        first = make_event($urandom_range(0, 7), low + longint'($urandom_range(0, 4095)));
        count = 1;
      end
      lanes.valid <= count == 0 ? 2'b00 : count == 1 ? 2'b01 : 2'b11;
      lanes.lane[0] <= first;
      lanes.lane[1] <= other;
      lanes.watermark <= TIME_W'((start_time + high) & TIME_MASK);
      stream_index <= stream_index + 1;
    end
  end

  // Pass sequence
  logic [2:0] last_pass;
  logic last_busy;
  int unsigned passes_seen;
  longint unsigned pass_cycle;
  longint unsigned pass_step;

  // Pass 0 starts once the 2,048-cycle clear is over
  always @(posedge clk) begin
    if (ctl.acq_busy && !last_busy) begin
      pass_cycle <= cycle + 2048;
    end else if (ctl.acq_busy && ctl.acq_pass != last_pass && ctl.acq_pass != 3'd0) begin
      passes_seen++;
      pass_step  <= cycle - pass_cycle;
      pass_cycle <= cycle;
    end
    last_pass <= ctl.acq_pass;
    last_busy <= ctl.acq_busy;
  end

  // Register defaults of the specification, template of the pilot pulse:
  // a peak on tap 8 over a negative floor
  task automatic configure();
    ctl.span_ppm = 8'(span_ppm);
    ctl.dwell_us = 8'(dwell_us);
    ctl.acq_start = 1'b0;
    ctl.acq_abort = 1'b0;
    ctl.pilot_select = select_b;
    ctl.acq_ratio = 8'h30;
    ctl.acq_min_peak = 16'(min_peak);
    for (int j = 0; j < 16; j++) begin
      ctl.acq_template[j] = -8'sd12;
    end
    ctl.acq_template[6]  = 8'sd4;
    ctl.acq_template[7]  = 8'sd32;
    ctl.acq_template[8]  = 8'sd64;
    ctl.acq_template[9]  = 8'sd32;
    ctl.acq_template[10] = 8'sd4;
  endtask

  task automatic restart_stream();
    stream_on = 1'b0;
    @(posedge clk);
    phase_u = uniform() * true_period_u + 3.0 * TICK_U;
    pilot_index = -1;
    echo_pending = 1'b0;
    next_pilot = 0;
    next_pilot = draw_pilot();
    stream_on = 1'b1;
  endtask

  task automatic pulse_start();
    @(posedge clk);
    ctl.pilot_select <= select_b;
    ctl.acq_start <= 1'b1;
    @(posedge clk);
    ctl.acq_start <= 1'b0;
    if (other_pilot) ctl.pilot_select <= !select_b;
  endtask

  // Stream time of the stimulus, as a real, for a time of the hand-off
  function automatic real stream_time(input time_t t, input logic [EPOCH_FRAC_W-1:0] frac);
    longint unsigned relative;
    relative = (longint'(t) - start_time) & TIME_MASK;
    if (relative[TIME_W-1]) begin
      return real'(longint'(relative) - longint'(TIME_MASK) - 1) + real'(frac) / 4194304.0;
    end
    return real'(relative) + real'(frac) / 4194304.0;
  endfunction

  // Wait for the end of an acquisition; 1 on success
  task automatic wait_result(output logic success, output longint unsigned took);
    longint unsigned began;
    began   = cycle;
    success = 1'b0;
    forever begin
      @(posedge clk);
      if (handoff.valid) begin
        success = 1'b1;
        break;
      end
      if (ctl.acq_fail_pulse) begin
        break;
      end
    end
    took = cycle - began;
  endtask

  real last_error_ppb;

  task automatic check_result(input longint unsigned took);
    real period_ppb;
    real error_ppb;
    real epoch_u;
    real grid_index;
    real epoch_error_u;
    real time_us;

    @(posedge clk);
    if (!ctl.acq_done || ctl.acq_fail || ctl.acq_busy) begin
      $error("status after hand-off: done %0b fail %0b busy %0b", ctl.acq_done, ctl.acq_fail,
             ctl.acq_busy);
      errors++;
    end

    period_ppb = (real'(handoff.period) / real'(slot_period) - 1.0) * 1.0e9;
    error_ppb  = period_ppb - offset_ppb;
    last_error_ppb = error_ppb;
    if (error_ppb > tolerance_ppb || error_ppb < -tolerance_ppb) begin
      $error("frequency %0.1f ppb, truth %0.1f ppb, tolerance %0.1f", period_ppb, offset_ppb,
             tolerance_ppb);
      errors++;
    end
    if ($itor(
            ctl.acq_freq_ppb
        ) - period_ppb > 2.0 || $itor(
            ctl.acq_freq_ppb
        ) - period_ppb < -2.0) begin
      $error("ACQ_FREQ %0d ppb does not match the period's %0.1f ppb", ctl.acq_freq_ppb,
             period_ppb);
      errors++;
    end

    // Nearest point of the true pilot grid
    epoch_u = stream_time(handoff.epoch, handoff.epoch_frac);
    grid_index = $floor((epoch_u - phase_u) / true_period_u + 0.5);
    epoch_error_u = epoch_u - phase_u - grid_index * true_period_u;
    if (epoch_error_u > epoch_bins * BIN_U || epoch_error_u < -(epoch_bins * BIN_U)) begin
      $error("epoch %0.1f u from the pilot grid, bound %0d bins", epoch_error_u, epoch_bins);
      errors++;
    end
    if (epoch_u > real'(stream_index * TICK_U)) begin
      $error("epoch after the watermark");
      errors++;
    end
    if (handoff.pilot_b !== select_b) begin
      $error("hand-off names pilot %0b, SELECT was %0b at START", handoff.pilot_b, select_b);
      errors++;
    end
    if (ctl.acq_phase != handoff.epoch[31:0]) begin
      $error("ACQ_PHASE %h is not the epoch's low bits", ctl.acq_phase);
      errors++;
    end

    time_us = real'(took) / real'(CYCLES_PER_US);
    $display("FIGURE acq offset_ppm=%0.4f err_ppb=%0.1f time_us=%0.1f", offset_ppb / 1000.0,
             error_ppb, time_us);
    $display("bench: epoch error %0.1f ps (%0.2f bins), %0d passes, %0d pilots",
             epoch_error_u * FINE_PS, epoch_error_u / BIN_U, passes_seen, pilots_sent);
    if (dwell_us == 100 && time_us > 890.0) begin
      $error("hand-off after %0.1f us, budget 890 us", time_us);
      errors++;
    end
  endtask

  // One acquisition from START that must succeed
  task automatic acquire_once();
    logic success;
    longint unsigned took;
    passes_seen = 0;
    pulse_start();
    @(posedge clk);
    if (!ctl.acq_busy) begin
      $error("START did not set BUSY");
      errors++;
    end
    wait_result(success, took);
    if (!success) begin
      $error("acquisition failed at offset %0.1f ppb", offset_ppb);
      errors++;
    end else begin
      check_result(took);
      if (passes_seen != (2 * span_ppm + 1 + 7) / 8) begin
        $error("%0d passes for a span of %0d ppm", passes_seen + 1, span_ppm);
        errors++;
      end
    end
  endtask

  // A second START while busy is ignored, and a new acquisition after a
  // finished one clears DONE and the histograms
  task automatic run_twice();
    pulse_start();
    repeat (abort_cycle) @(posedge clk);
    if (ctl.acq_pass == 3'd0 || !ctl.acq_busy) begin
      $error("twice: not in a later pass at cycle %0d", abort_cycle);
      errors++;
    end
    pulse_start();
    begin
      logic success;
      longint unsigned took;
      wait_result(success, took);
      if (!success) begin
        $error("twice: first acquisition failed");
        errors++;
      end
    end
    @(posedge clk);
    acquire_once();
  endtask

  // Repeated acquisitions of one offset over fresh jitter. The pilot jumps
  // by a random phase while the unit is idle, so every draw also sees a new
  // sub-bin phase in its coarse pass.
  task automatic run_spread();
    int fd;
    real sum_squares;
    real largest;
    int unsigned failed_before;

    fd = $fopen({out_dir, "/spread.txt"}, "w");
    if (fd == 0) begin
      $fatal(1, "cannot write %s/spread.txt", out_dir);
    end
    $fdisplay(fd, "stated dwell_us=%0d span_ppm=%0d offset_ppb=%0.1f rms_ppb=%0.1f bound_ppb=%0.1f draws=%0d",
              dwell_us, span_ppm, offset_ppb, rms_ppb, tolerance_ppb, draws);
    sum_squares = 0.0;
    largest = 0.0;
    for (int draw = 0; draw < draws; draw++) begin
      phase_u += uniform() * true_period_u;
      repeat (20) @(posedge clk);
      failed_before = errors;
      last_error_ppb = 1.0e9;
      acquire_once();
      if (errors != failed_before) begin
        $display("bench: draw %0d failed", draw);
      end
      $fdisplay(fd, "draw %0d err_ppb=%0.3f pass_us=%0.3f", draw, last_error_ppb,
                real'(pass_step) / real'(CYCLES_PER_US));
      sum_squares += last_error_ppb * last_error_ppb;
      if (last_error_ppb > largest || -last_error_ppb > largest) begin
        largest = last_error_ppb < 0.0 ? -last_error_ppb : last_error_ppb;
      end
    end
    $fclose(fd);
    $display("FIGURE acq_spread dwell_us=%0d draws=%0d rms_ppb=%0.1f max_ppb=%0.1f stated_rms_ppb=%0.1f bound_ppb=%0.1f",
             dwell_us, draws, $sqrt(sum_squares / real'(draws)), largest, rms_ppb, tolerance_ppb);
  endtask

  task automatic run_noise();
    logic success;
    longint unsigned took;
    pulse_start();
    wait_result(success, took);
    @(posedge clk);
    if (success || !ctl.acq_fail || ctl.acq_done || ctl.acq_busy || handoff.valid) begin
      $error("expected failure: success %0b fail %0b done %0b busy %0b", success, ctl.acq_fail,
             ctl.acq_done, ctl.acq_busy);
      errors++;
    end
    $display("bench: failed as expected after %0d cycles", took);
  endtask

  task automatic run_abort();
    pulse_start();
    repeat (abort_cycle) @(posedge clk);
    $display("bench: abort in pass %0d", ctl.acq_pass);
    ctl.acq_abort <= 1'b1;
    @(posedge clk);
    ctl.acq_abort <= 1'b0;
    repeat (20) @(posedge clk);
    if (ctl.acq_busy || ctl.acq_done || ctl.acq_fail) begin
      $error("abort: busy %0b done %0b fail %0b", ctl.acq_busy, ctl.acq_done, ctl.acq_fail);
      errors++;
    end
    // The histograms hold the aborted pass; a new run must clear them
    acquire_once();
  endtask

  task automatic run_reset();
    pulse_start();
    repeat (abort_cycle) @(posedge clk);
    $display("bench: reset in pass %0d, busy %0b", ctl.acq_pass, ctl.acq_busy);
    rst_n <= 1'b0;
    ctl.acq_start <= 1'b1;
    repeat (5) @(posedge clk);
    if (ctl.acq_busy || handoff.valid) begin
      $error("reset: busy %0b during reset", ctl.acq_busy);
      errors++;
    end
    rst_n <= 1'b1;
    ctl.acq_start <= 1'b0;
    @(posedge clk);
    // First cycle after reset: START is taken
    ctl.acq_start <= 1'b1;
    @(posedge clk);
    ctl.acq_start <= 1'b0;
    @(posedge clk);
    if (!ctl.acq_busy) begin
      $error("reset: START in the first cycle after reset not taken");
      errors++;
    end
    begin
      logic success;
      longint unsigned took;
      wait_result(success, took);
      if (!success) begin
        $error("reset: acquisition after reset failed");
        errors++;
      end else begin
        check_result(took);
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "acquire";
    if (!$value$plusargs("offset_ppb=%f", offset_ppb)) offset_ppb = 0.0;
    if (!$value$plusargs("miss=%f", miss_rate)) miss_rate = 0.01;
    if (!$value$plusargs("dwell=%d", dwell_us)) dwell_us = 100;
    // A short dwell sees fewer pilots over a shorter baseline
    if (!$value$plusargs("tol_ppb=%f", tolerance_ppb)) begin
      tolerance_ppb = dwell_us >= 100 ? 62.5 : 200.0;
    end
    if (!$value$plusargs("span=%d", span_ppm)) span_ppm = 25;
    if (!$value$plusargs("epoch_bins=%d", epoch_bins)) epoch_bins = 1;
    if (!$value$plusargs("abort_at=%d", abort_cycle)) abort_cycle = 3000;
    if (!$value$plusargs("start=%d", start_time)) start_time = 64'h0000_1234_5678_9000;
    start_time = start_time & TIME_MASK;
    if (!$value$plusargs("min_peak=%d", min_peak)) min_peak = 16;
    if (!$value$plusargs("draws=%d", draws)) draws = 1;
    if (!$value$plusargs("rms_ppb=%f", rms_ppb)) rms_ppb = 0.0;
    if (!$value$plusargs("dir=%s", out_dir)) out_dir = "";
    if (test_name == "spread" && out_dir == "") begin
      $fatal(1, "no +dir for the spread file");
    end
    noise_only = test_name == "noise";
    echo = test_name == "echo";
    begin
      string pilot_name;
      if (!$value$plusargs("pilot=%s", pilot_name)) pilot_name = "a";
      select_b = pilot_name == "b";
    end
    if (!$value$plusargs("other=%d", other_pilot)) other_pilot = 1'b0;
    echo = echo || other_pilot;
    main_input = select_b ? PILOT_B_INPUT : PILOT_INPUT;
    other_input = select_b ? PILOT_INPUT : PILOT_B_INPUT;
    next_is_echo = 1'b0;
    jitter_u = JITTER_PS / FINE_PS;
    if (!$value$plusargs("period=%h", slot_period)) slot_period = PERIOD_NOMINAL;
    true_period_u = real'(slot_period) / 4194304.0 * 256.0 * (1.0 + offset_ppb * 1.0e-9);
    watchdog_cycles = ((dwell_us + 20) * CYCLES_PER_US * 8 * 2 + 20_000) * draws;

    errors = 0;
    stream_on = 1'b0;
    pilots_sent = 0;
    configure();
    lanes.ready = 1'b1;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    restart_stream();
    repeat (SETTLE) @(posedge clk);

    case (test_name)
      "acquire": acquire_once();
      "spread": run_spread();
      "noise": run_noise();
      "weak": run_noise();
      "echo": run_noise();
      "twice": run_twice();
      "abort": run_abort();
      "reset": run_reset();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    repeat (10) @(posedge clk);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
