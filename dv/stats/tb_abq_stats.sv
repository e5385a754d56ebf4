// Unit testbench of the stats unit
//
// The bench stands in for the slot map and the register file. It sends
// random record streams on both lanes, paced per input like the front ends
// (one record per two cycles on average, in bursts), with same-bin pairs and
// hot bins to make the histogram updates collide. Its own model counts the
// records, keeps both histogram intervals and predicts every snapshot and
// every window read. Merge lane events of every input, the pilots among
// them, run beside the records. +test=NAME runs one group (all but saturation by
// default), and +rounds=N sizes the random run. The overflow test floods one
// input past its queue, where the bins of an interval must add up to its
// count less STATS_HIST_DROP.
module tb_abq_stats #(
    parameter int unsigned COUNT_W = 32
);
  import abq_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 600_000;
  localparam int unsigned QUEUE_DEPTH = 32;
  localparam int unsigned BINS = 256;
  localparam int unsigned BURST_CREDIT = 24;
  localparam int unsigned DRAIN_BOUND = QUEUE_DEPTH + 8;
  localparam longint unsigned COUNT_MAX = (64'd1 << COUNT_W) - 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic slip_pulse;
  logic lock_lost_pulse;

  always #1302ps clk = !clk;

  abq_record_if rec ();
  abq_lane_if lanes ();
  abq_stats_ctl_if ctl ();

  abq_stats #(
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .COUNT_W    (COUNT_W)
  ) u_stats (
      .clk            (clk),
      .rst_n          (rst_n),
      .rec            (rec),
      .lanes          (lanes),
      .slip_pulse     (slip_pulse),
      .lock_lost_pulse(lock_lost_pulse),
      .ctl            (ctl)
  );

  // Record fields the unit does not read: every record lies inside a run
  assign rec.covered = '1;
  assign rec.slot_class = '0;
  assign rec.restart = 1'b0;
  assign rec.reconfig = 1'b0;
  assign rec.run = 1'b1;
  assign rec.sift_cfg = SIFT_CFG_RESET;
  assign rec.decoy_cfg = DECOY_CFG_RESET;
  assign lanes.watermark = '0;
  assign lanes.ready = 1'b1;

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: test ran past %0d cycles", WATCHDOG_CYCLES);
  end

  // Traffic settings
  logic traffic_on;
  int busy_percent;
  int pair_percent;
  int same_bin_percent;
  int hot_percent;
  int gate_percent;
  int frame_percent;
  int marker_percent;
  int pulse_percent;
  int lane_percent;
  logic [NUM_DATA_INPUTS-1:0] input_mask;
  int flood_input;
  int paced_input;
  logic same_bin_on;
  int drop_pulses_seen;
  logic [7:0] hot_bins[4];
  int credit[NUM_DATA_INPUTS];

  // Model
  longint unsigned live_count[NUM_DATA_INPUTS];
  longint unsigned live_gated[NUM_DATA_INPUTS];
  longint unsigned live_slips;
  longint unsigned live_lock_losses;
  longint unsigned snap_count[NUM_DATA_INPUTS];
  longint unsigned snap_gated[NUM_DATA_INPUTS];
  longint unsigned snap_slips;
  longint unsigned snap_lock_losses;
  longint unsigned live_pilots[NUM_PILOTS];
  longint unsigned snap_pilots[NUM_PILOTS];
  longint unsigned pilots_sent;
  longint unsigned live_hist[NUM_DATA_INPUTS][BINS];
  longint unsigned frozen_hist[NUM_DATA_INPUTS][BINS];
  longint unsigned records_sent;
  longint unsigned collisions_sent;
  int takes_on_repeated_bin;
  logic [LANES-1:0] last_hit;
  int last_hit_input[LANES];
  int last_hit_bin[LANES];

  // Bench state
  int errors;
  int checks;
  int cycle;
  int pulses_seen;
  int takes_seen;
  int snapshots_sent;
  int last_take_cycle;
  logic model_pending;
  logic model_draining;
  logic model_window_busy;
  int drain_max;
  string test_name;
  int rounds;

  function automatic longint unsigned saturate(longint unsigned value);
    return value > COUNT_MAX ? COUNT_MAX : value;
  endfunction

  function void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  function void expect_equal(string what, longint unsigned got, longint unsigned want);
    checks++;
    if (got != want) fail($sformatf("%s: got %0d, expected %0d", what, got, want));
  endfunction

  function void model_reset();
    for (int i = 0; i < NUM_DATA_INPUTS; i++) begin
      live_count[i] = 0;
      live_gated[i] = 0;
      snap_count[i] = 0;
      snap_gated[i] = 0;
      for (int b = 0; b < BINS; b++) begin
        live_hist[i][b]   = 0;
        frozen_hist[i][b] = 0;
      end
    end
    live_slips = 0;
    live_lock_losses = 0;
    snap_slips = 0;
    snap_lock_losses = 0;
    for (int p = 0; p < NUM_PILOTS; p++) begin
      live_pilots[p] = 0;
      snap_pilots[p] = 0;
    end
  endfunction

  function automatic int pilot_of(int input_id);
    if (input_id == PILOT_INPUT) return 0;
    if (input_id == PILOT_B_INPUT) return 1;
    return -1;
  endfunction

  // The model takes each port cycle as the unit sees it: the snapshot rule
  // first, then the records and pulses of that cycle. A command is taken in
  // its own cycle unless the last snapshot is still draining (then in the
  // cycle of its pulse) or a window read is outstanding (then in the cycle
  // of the answer); a request in the same cycle goes first.
  always @(posedge clk) begin
    logic take;
    logic repeated;
    cycle++;
    repeated = 1'b0;
    if (!rst_n) begin
      model_reset();
      model_pending = 1'b0;
      model_draining = 1'b0;
      model_window_busy = 1'b0;
    end else begin
      if (ctl.snapshot_pulse) begin
        pulses_seen++;
        if (!model_draining) fail("snapshot pulse without a snapshot");
        if (cycle - last_take_cycle > drain_max) drain_max = cycle - last_take_cycle;
        check_registers("at the snapshot pulse");
        model_draining = 1'b0;
      end
      if (ctl.resid_ack) model_window_busy = 1'b0;
      take = (ctl.snapshot || model_pending) && !model_draining && !model_window_busy
          && !ctl.resid_request;
      model_pending = (ctl.snapshot || model_pending) && !take;
      if (ctl.resid_request) model_window_busy = 1'b1;
      if (model_draining && cycle - last_take_cycle > int'(DRAIN_BOUND)) begin
        fail($sformatf("no snapshot pulse %0d cycles after the snapshot", cycle - last_take_cycle));
        model_draining = 1'b0;
      end

      if (take) begin
        takes_seen++;
        last_take_cycle = cycle;
        model_draining  = 1'b1;
        for (int i = 0; i < NUM_DATA_INPUTS; i++) begin
          snap_count[i] = live_count[i];
          snap_gated[i] = live_gated[i];
          live_count[i] = 0;
          live_gated[i] = 0;
          for (int b = 0; b < BINS; b++) begin
            frozen_hist[i][b] = live_hist[i][b];
            live_hist[i][b]   = 0;
          end
        end
        snap_slips = live_slips;
        snap_lock_losses = live_lock_losses;
        live_slips = 0;
        live_lock_losses = 0;
        for (int p = 0; p < NUM_PILOTS; p++) begin
          snap_pilots[p] = live_pilots[p];
          live_pilots[p] = 0;
        end
      end

      // Pilot events count in the cycle they leave the merge
      for (int lane = 0; lane < LANES; lane++) begin
        int pilot;
        pilot = pilot_of(int'(lanes.lane[lane].input_id));
        if (lanes.valid[lane] && pilot >= 0) begin
          live_pilots[pilot] = saturate(live_pilots[pilot] + 1);
        end
      end

      for (int lane = 0; lane < LANES; lane++) begin
        if (rec.valid[lane] && !rec.frame_start && rec.word[lane][63:60] < 4'd8) begin
          int input_id;
          int bin;
          input_id = int'(rec.word[lane][62:60]);
          bin = int'(rec.word[lane][55:48]);
          live_count[input_id] = saturate(live_count[input_id] + 1);
          if (rec.word[lane][59]) live_gated[input_id] = saturate(live_gated[input_id] + 1);
          live_hist[input_id][bin] = saturate(live_hist[input_id][bin] + 1);
          for (int earlier = 0; earlier < LANES; earlier++) begin
            if (last_hit[earlier] && last_hit_input[earlier] == input_id
                && last_hit_bin[earlier] == bin) begin
              repeated = 1'b1;
            end
          end
        end
      end
      if (take && repeated) takes_on_repeated_bin++;

      // Bins hit in this cycle, for the next one
      for (int lane = 0; lane < LANES; lane++) begin
        last_hit[lane] = rec.valid[lane] && !rec.frame_start && rec.word[lane][63:60] < 4'd8;
        last_hit_input[lane] = int'(rec.word[lane][62:60]);
        last_hit_bin[lane] = int'(rec.word[lane][55:48]);
      end
      if (slip_pulse) live_slips = saturate(live_slips + 1);
      if (lock_lost_pulse) live_lock_losses = saturate(live_lock_losses + 1);
    end
  end

  function void check_registers(string when);
    for (int i = 0; i < NUM_DATA_INPUTS; i++) begin
      expect_equal($sformatf("STATS_COUNT%0d %s", i, when), ctl.count[i], snap_count[i]);
      expect_equal($sformatf("STATS_GATED%0d %s", i, when), ctl.gated[i], snap_gated[i]);
    end
    expect_equal({"STATS_SLIPS ", when}, ctl.slips, snap_slips);
    expect_equal({"STATS_LOCK_LOSS ", when}, ctl.lock_losses, snap_lock_losses);
    for (int p = 0; p < NUM_PILOTS; p++) begin
      expect_equal($sformatf("STATS_PILOT%0d %s", p, when), ctl.pilots[p], snap_pilots[p]);
    end
    if (flood_input < 0) expect_equal({"STATS_HIST_DROP ", when}, ctl.hist_drops, 0);
  endfunction

  always @(posedge clk) begin
    if (rst_n && ctl.hist_drop_pulse) drop_pulses_seen++;
  end

  // Stream: per-input credit of half a record a cycle, up to a burst
  function automatic logic [7:0] pick_bin();
    if ($urandom_range(0, 99) < hot_percent) return hot_bins[$urandom_range(0, 3)];
    return 8'($urandom);
  endfunction

  function automatic record_t detection_word(int input_id, logic [7:0] bin);
    record_flags_t flags;
    flags = record_flags_t'($urandom);
    flags.in_gate = $urandom_range(0, 99) < gate_percent;
    return pack_detection(
        INPUT_W'(input_id), flags, {bin, 4'($urandom)}, SLOT_W'($urandom), FRAME_W'($urandom)
    );
  endfunction

  function automatic int pick_input(int need);
    int candidates[$];
    for (int i = 0; i < NUM_DATA_INPUTS; i++) begin
      if (input_mask[i] && credit[i] >= need) candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(0, candidates.size()-1)];
  endfunction

  task drive_idle();
    rec.valid = '0;
    rec.frame_start = 1'b0;
    rec.word = '0;
    rec.mapped_slot = '0;
    slip_pulse = 1'b0;
    lock_lost_pulse = 1'b0;
  endtask

  task drive_cycle();
    int first;
    int second;
    logic [7:0] bin;
    drive_idle();
    for (int lane = 0; lane < LANES; lane++) rec.word[lane] = {$urandom, $urandom};
    for (int i = 0; i < NUM_DATA_INPUTS; i++) begin
      if (credit[i] < 2 * int'(BURST_CREDIT)) credit[i]++;
    end
    if (!traffic_on) return;

    if (paced_input >= 0) begin
      drive_paced();
      return;
    end
    if (same_bin_on) begin
      drive_same_bin();
      return;
    end

    // Both lanes of one input on two bins every cycle
    if (flood_input >= 0) begin
      bin = 8'($urandom);
      rec.valid = 2'b11;
      rec.word[0] = detection_word(flood_input, bin);
      rec.word[1] = detection_word(flood_input, bin + 8'($urandom_range(1, 255)));
      records_sent += 2;
      return;
    end
    slip_pulse = $urandom_range(0, 99) < pulse_percent;
    lock_lost_pulse = $urandom_range(0, 99) < pulse_percent;
    if ($urandom_range(0, 99) >= busy_percent) return;

    if ($urandom_range(0, 99) < frame_percent) begin
      rec.valid = 2'b11;
      rec.frame_start = 1'b1;
      rec.word[0] = pack_frame_first(1'($urandom), 1'($urandom), FRAME_W'($urandom));
      rec.word[1] = pack_frame_second(SERVO_OPEN_LOOP, DCO_W'($urandom), PHASE_ERR_W'($urandom));
      return;
    end
    if ($urandom_range(0, 99) < marker_percent) begin
      rec.valid   = 2'b01;
      rec.word[0] = pack_drop(3'($urandom), $urandom);
      return;
    end

    // Two records of one input, often on one bin
    if ($urandom_range(0, 99) < pair_percent) begin
      first = pick_input(4);
      if (first >= 0) begin
        bin = pick_bin();
        rec.valid = 2'b11;
        rec.word[0] = detection_word(first, bin);
        if ($urandom_range(0, 99) < same_bin_percent) begin
          collisions_sent++;
        end else begin
          bin = pick_bin();
        end
        rec.word[1] = detection_word(first, bin);
        credit[first] -= 4;
        records_sent += 2;
        return;
      end
    end

    first = pick_input(2);
    if (first < 0) return;
    credit[first] -= 2;
    rec.valid   = 2'b01;
    rec.word[0] = detection_word(first, pick_bin());
    records_sent++;
    second = pick_input(2);
    if (second >= 0 && $urandom_range(0, 99) < busy_percent) begin
      credit[second] -= 2;
      rec.valid   = 2'b11;
      rec.word[1] = detection_word(second, pick_bin());
      records_sent++;
    end
  endtask

  // One input at DEAD_TIME = 2: a record every second cycle, and in some of
  // those cycles a second record on lane 1, as when the merge lets out one
  // it held back
  logic paced_phase;
  int   paced_pairs;

  task drive_paced();
    paced_phase = !paced_phase;
    if (!paced_phase) return;
    rec.valid   = 2'b01;
    rec.word[0] = detection_word(paced_input, pick_bin());
    records_sent++;
    if ($urandom_range(0, 99) < pair_percent) begin
      rec.valid   = 2'b11;
      rec.word[1] = detection_word(paced_input, pick_bin());
      paced_pairs++;
      records_sent++;
    end
  endtask

  // Runs of records on a few bins, at most one queue entry per input and
  // cycle. Kinds: one bin every cycle, same-bin pairs every cycle, two bins
  // in turn, two inputs on one bin, a random choice of two bins with gaps,
  // and three bins in turn.
  localparam int unsigned SAME_BIN_KINDS = 6;

  int same_kind;
  int same_left;
  int same_step;
  int same_input;
  int same_other;
  logic [7:0] same_bins[3];

  task drive_same_bin();
    logic [7:0] bin;
    logic pair;
    if (same_left == 0) begin
      same_kind = $urandom_range(0, SAME_BIN_KINDS - 1);
      same_left = $urandom_range(4, 40);
      same_step = 0;
      same_input = $urandom_range(0, NUM_DATA_INPUTS - 1);
      same_other = (same_input + $urandom_range(1, NUM_DATA_INPUTS - 1)) % NUM_DATA_INPUTS;
      // Half of the runs pair a bin with its neighbour in the same RAM word
      same_bins[0] = hot_bins[$urandom_range(0, 3)];
      same_bins[1] = same_bins[0] ^ 8'($urandom_range(1, 255));
      same_bins[2] = same_bins[1] ^ 8'($urandom_range(1, 255));
      if ($urandom_range(0, 1) == 1) begin
        same_bins[1] = same_bins[0] ^ 8'd1;
        same_bins[2] = same_bins[0] ^ 8'd2;
      end
      if (same_bins[2] == same_bins[0]) same_bins[2] = same_bins[0] + 8'd1;
    end
    same_left--;
    same_step++;
    pair = $urandom_range(0, 1) == 1;
    case (same_kind)
      0: bin = same_bins[0];
      1: begin
        bin  = same_bins[0];
        pair = 1'b1;
      end
      2: bin = same_bins[same_step%2];
      3: begin
        bin = same_bins[0];
        rec.valid = 2'b11;
        rec.word[0] = detection_word(same_input, bin);
        rec.word[1] = detection_word(same_other, bin);
        records_sent += 2;
        return;
      end
      4: begin
        if ($urandom_range(0, 4) == 0) return;
        bin = same_bins[$urandom_range(0, 1)];
      end
      default: bin = same_bins[same_step%3];
    endcase
    rec.valid   = pair ? 2'b11 : 2'b01;
    rec.word[0] = detection_word(same_input, bin);
    rec.word[1] = detection_word(same_input, bin);
    records_sent += pair ? 2 : 1;
    if (pair) collisions_sent++;
  endtask

  always @(negedge clk) drive_cycle();

  // Merge lanes. They draw from a generator of their own, because some
  // simulators share $urandom between processes and the record stream must
  // draw the same numbers as without the lanes.
  logic [63:0] lane_random = 64'h9E37_79B9_7F4A_7C15;

  function automatic int unsigned lane_draw(int unsigned limit);
    lane_random ^= lane_random << 13;
    lane_random ^= lane_random >> 7;
    lane_random ^= lane_random << 17;
    return int'(lane_random[63:32] % limit);
  endfunction

  always @(negedge clk) begin
    lanes.valid = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      lanes.lane[lane].input_id = INPUT_W'(lane_draw(NUM_INPUTS));
      lanes.lane[lane].time_stamp = TIME_W'(lane_random);
      lanes.lane[lane].code = CODE_W'(lane_draw(256));
      lanes.lane[lane].gap = GAP_W'(lane_draw(65536));
    end
    if (traffic_on && lane_draw(100) < lane_percent) begin
      lanes.valid = lane_draw(4) == 0 ? 2'b11 : 2'b01;
      for (int lane = 0; lane < LANES; lane++) begin
        if (lanes.valid[lane] && pilot_of(int'(lanes.lane[lane].input_id)) >= 0) pilots_sent++;
      end
    end
  end

  // Host side of the unit
  task host_idle();
    ctl.snapshot = 1'b0;
    ctl.resid_request = 1'b0;
    ctl.resid_input = '0;
    ctl.resid_bin = '0;
  endtask

  task snapshot();
    ctl.snapshot = 1'b1;
    snapshots_sent++;
    @(negedge clk);
    ctl.snapshot = 1'b0;
  endtask

  task wait_pulses();
    @(negedge clk);
    while (model_pending || model_draining) @(negedge clk);
  endtask

  // One window read, answered with wait states. The expected value is the
  // model's frozen bin in the answer cycle, before a held snapshot moves it.
  task read_bin(int input_id, int bin, output longint unsigned value,
                output longint unsigned expected);
    int waited;
    ctl.resid_request = 1'b1;
    ctl.resid_input = INPUT_W'(input_id);
    ctl.resid_bin = 8'(bin);
    @(negedge clk);
    host_idle();
    waited = 0;
    while (!ctl.resid_ack) begin
      @(negedge clk);
      waited++;
      if (waited > int'(DRAIN_BOUND) + 8) begin
        fail($sformatf("no window answer for input %0d bin %0d", input_id, bin));
        break;
      end
    end
    value = ctl.resid_rdata;
    expected = frozen_hist[input_id][bin];
    @(negedge clk);
  endtask

  task check_bin(int input_id, int bin);
    longint unsigned value;
    longint unsigned expected;
    read_bin(input_id, bin, value, expected);
    expect_equal($sformatf("bin %0d of input %0d", bin, input_id), value, expected);
  endtask

  task check_some_bins(int reads);
    repeat (reads) begin
      if ($urandom_range(0, 1) == 0)
        check_bin($urandom_range(0, 7), hot_bins[$urandom_range(0, 3)]);
      else check_bin($urandom_range(0, 7), $urandom_range(0, BINS - 1));
    end
  endtask

  task check_all_bins();
    for (int i = 0; i < NUM_DATA_INPUTS; i++) begin
      for (int b = 0; b < BINS; b++) check_bin(i, b);
    end
  endtask

  task idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task traffic_defaults();
    busy_percent = 95;
    pair_percent = 20;
    same_bin_percent = 50;
    hot_percent = 20;
    gate_percent = 60;
    frame_percent = 3;
    marker_percent = 2;
    pulse_percent = 5;
    lane_percent = 60;
    input_mask = '1;
    for (int k = 0; k < 4; k++) hot_bins[k] = 8'($urandom);
  endtask

  task apply_reset(int cycles);
    rst_n = 1'b0;
    idle(cycles);
    rst_n = 1'b1;
  endtask

  // Snapshots under full traffic, window reads that wait for the drain
  task test_random();
    $display("test random (%0d rounds)", rounds);
    traffic_defaults();
    traffic_on = 1'b1;
    for (int r = 0; r < rounds; r++) begin
      idle($urandom_range(20, 600));
      snapshot();
      if ($urandom_range(0, 1) == 0) begin
        check_some_bins(4);
        wait_pulses();
      end else begin
        wait_pulses();
        check_some_bins(8);
      end
      check_registers($sformatf("in round %0d", r));
      if ($urandom_range(0, 2) == 0) traffic_defaults();
    end
    traffic_on = 1'b0;
    idle(DRAIN_BOUND);
    snapshot();
    wait_pulses();
    check_registers("after the traffic");
    check_all_bins();
  endtask

  // Both lanes on one input and one bin as often as the pacing allows
  task test_collisions();
    $display("test collisions");
    traffic_defaults();
    pair_percent = 90;
    same_bin_percent = 80;
    hot_percent = 70;
    traffic_on = 1'b1;
    idle(3000);
    snapshot();
    idle(1000);
    traffic_on = 1'b0;
    wait_pulses();
    check_registers("after colliding traffic");
    check_all_bins();
    expect_equal("same-bin pairs sent", collisions_sent > 100, 1);
  endtask

  // One or two inputs at their full rate in bursts, so their queues fill
  task test_burst();
    $display("test burst");
    traffic_defaults();
    pair_percent = 100;
    same_bin_percent = 0;
    hot_percent = 0;
    repeat (6) begin
      input_mask = NUM_DATA_INPUTS'(1) << $urandom_range(0, 7);
      if ($urandom_range(0, 1) == 0) input_mask |= NUM_DATA_INPUTS'(1) << $urandom_range(0, 7);
      idle(100);
      traffic_on = 1'b1;
      idle($urandom_range(200, 800));
      snapshot();
      check_some_bins(4);
      idle($urandom_range(0, 100));
      traffic_on = 1'b0;
      wait_pulses();
      check_registers("after a burst");
    end
    idle(DRAIN_BOUND);
    snapshot();
    wait_pulses();
    check_registers("after the bursts");
    check_all_bins();
  endtask

  // Back-to-back snapshots: each is taken at the cycle it is sent once the
  // last has drained, and one sent while draining waits for it
  task test_snapshot();
    $display("test snapshot");
    traffic_defaults();
    pair_percent = 50;
    traffic_on   = 1'b1;
    idle(300);
    repeat (20) begin
      snapshot();
      wait_pulses();
      check_registers("back to back");
      check_some_bins(2);
    end

    // A second command during the drain is held until its pulse, and a
    // third one while held merges with it
    repeat (8) begin
      idle($urandom_range(50, 200));
      snapshot();
      idle($urandom_range(0, 6));
      snapshot();
      if ($urandom_range(0, 1) == 0) snapshot();
      check_some_bins(2);
      wait_pulses();
      check_registers("after a held snapshot");
    end
    traffic_on = 1'b0;
    wait_pulses();
    expect_equal("one pulse per snapshot taken", pulses_seen, takes_seen);
    check_all_bins();
  endtask

  // Counts past the top of the counter stay there
  task test_saturation();
    $display("test saturation (%0d-bit counters)", COUNT_W);
    traffic_defaults();
    hot_percent = 95;
    for (int k = 1; k < 4; k++) hot_bins[k] = hot_bins[0];
    pair_percent = 60;
    same_bin_percent = 70;
    gate_percent = 95;
    pulse_percent = 30;
    traffic_on = 1'b1;
    repeat (4) begin
      idle(int'(COUNT_MAX) * 16);
      snapshot();
      wait_pulses();
      check_registers("saturated");
      check_all_bins();
    end
    traffic_on = 1'b0;
    checks++;
    if (snap_count[0] != COUNT_MAX || snap_slips != COUNT_MAX || snap_pilots[0] != COUNT_MAX
        || snap_pilots[1] != COUNT_MAX) begin
      fail("saturation was not reached");
    end
  endtask

  // Reset in mid-traffic, while draining and while the window waits, then
  // a record, a snapshot and a window read in the first cycle after it
  task test_reset_mid();
    longint unsigned value;
    longint unsigned expected;
    $display("test reset_mid");
    traffic_defaults();
    traffic_on = 1'b1;
    for (int r = 0; r < 6; r++) begin
      idle($urandom_range(100, 400));
      if (r % 3 == 1) begin
        snapshot();
        idle($urandom_range(0, 3));
      end else if (r % 3 == 2) begin
        snapshot();
        ctl.resid_request = 1'b1;
        ctl.resid_input = INPUT_W'($urandom_range(0, 7));
        ctl.resid_bin = 8'($urandom);
        @(negedge clk);
        host_idle();
      end
      apply_reset($urandom_range(1, 3));

      // The first cycle after reset: the stream keeps going
      if (r % 2 == 0) begin
        snapshot();
        wait_pulses();
        check_registers("snapshot in the first cycle after reset");
      end else begin
        read_bin($urandom_range(0, 7), $urandom_range(0, BINS - 1), value, expected);
        expect_equal("window read in the first cycle after reset", value, 0);
      end
      idle($urandom_range(50, 200));
      snapshot();
      wait_pulses();
      check_registers("after reset");
      check_some_bins(16);
    end
    traffic_on = 1'b0;
  endtask

  // One input at DEAD_TIME = 2 for 4,000 cycles, with a second record in one
  // of its cycles in ten. No update may be lost, and every bin must match.
  task test_paced();
    $display("test paced");
    traffic_defaults();
    hot_percent = 0;
    pair_percent = 10;
    paced_input = $urandom_range(0, NUM_DATA_INPUTS - 1);
    paced_pairs = 0;
    drop_pulses_seen = 0;
    traffic_on = 1'b1;
    idle(4000);
    traffic_on = 1'b0;
    idle(DRAIN_BOUND);
    snapshot();
    wait_pulses();
    check_registers("after the paced burst");
    expect_equal("STATS_HIST_DROP after the paced burst", ctl.hist_drops, 0);
    expect_equal("drop pulses in the paced burst", drop_pulses_seen, 0);
    check_all_bins();
    checks++;
    if (paced_pairs < 150) fail($sformatf("only %0d paired records sent", paced_pairs));
    $display("input %0d: %0d records, %0d pairs", paced_input, snap_count[paced_input],
             paced_pairs);
    paced_input = -1;
  endtask

  // Runs on one bin, on two or three bins in turn, and on one bin from two
  // inputs, with snapshots taken in the middle of them, some held while the
  // last one drains
  task test_same_bin();
    $display("test same_bin");
    traffic_defaults();
    hot_bins[0] = 8'd0;
    hot_bins[1] = 8'd255;
    same_left   = 0;
    same_bin_on = 1'b1;
    traffic_on  = 1'b1;
    for (int r = 0; r < 16; r++) begin
      idle($urandom_range(30, 200));
      snapshot();
      if (r % 4 == 3) begin
        idle($urandom_range(0, 3));
        snapshot();
      end
      wait_pulses();
      check_registers($sformatf("in same-bin round %0d", r));
      for (int i = 0; i < NUM_DATA_INPUTS; i++) begin
        for (int k = 0; k < 4; k++) begin
          check_bin(i, hot_bins[k]);
          check_bin(i, hot_bins[k] ^ 8'd1);
        end
      end
      if (r % 4 == 1) traffic_defaults();
    end
    traffic_on  = 1'b0;
    same_bin_on = 1'b0;
    idle(DRAIN_BOUND);
    snapshot();
    wait_pulses();
    check_registers("after the same-bin runs");
    check_all_bins();
    checks++;
    if (takes_on_repeated_bin < 8) begin
      fail($sformatf("%0d snapshots on a bin hit the cycle before", takes_on_repeated_bin));
    end
    $display("%0d snapshots on a bin hit the cycle before", takes_on_repeated_bin);
  endtask

  // Every record of an interval is in its bins or in STATS_HIST_DROP
  task check_interval_sum(string when);
    longint unsigned value;
    longint unsigned expected;
    longint unsigned bin_sum;
    bin_sum = 0;
    for (int b = 0; b < BINS; b++) begin
      read_bin(flood_input, b, value, expected);
      bin_sum += value;
    end
    expect_equal({"bins plus STATS_HIST_DROP against the count ", when}, bin_sum + ctl.hist_drops,
                 snap_count[flood_input]);
    for (int i = 0; i < NUM_DATA_INPUTS; i++) begin
      expect_equal($sformatf("STATS_COUNT%0d %s", i, when), ctl.count[i], snap_count[i]);
    end
  endtask

  // Two records of one input on two bins every cycle. From an empty queue
  // the first 31 cycles fill it, and from then on every cycle loses its
  // lane-1 record. A snapshot under the flood splits the losses.
  task test_overflow();
    longint unsigned first_drops;
    longint unsigned second_drops;
    $display("test overflow");
    idle(DRAIN_BOUND);
    snapshot();
    wait_pulses();
    traffic_defaults();
    flood_input = $urandom_range(0, NUM_DATA_INPUTS - 1);
    traffic_on  = 1'b1;
    idle(400);
    snapshot();
    idle(300);
    traffic_on = 1'b0;
    wait_pulses();
    first_drops = ctl.hist_drops;
    expect_equal("STATS_HIST_DROP of the first flooded interval", first_drops,
                 snap_count[flood_input] / 2 - (QUEUE_DEPTH - 1));
    check_interval_sum("in the first flooded interval");
    idle(DRAIN_BOUND);
    snapshot();
    wait_pulses();
    second_drops = ctl.hist_drops;
    expect_equal("STATS_HIST_DROP of the second flooded interval", second_drops,
                 snap_count[flood_input] / 2);
    check_interval_sum("in the second flooded interval");
    expect_equal("drop pulses seen", drop_pulses_seen > 0, 1);

    // The next interval without a flood loses nothing
    snapshot();
    wait_pulses();
    expect_equal("STATS_HIST_DROP after the flood", ctl.hist_drops, 0);
    $display("%0d and %0d histogram updates dropped", first_drops, second_drops);
    flood_input = -1;
  endtask

  function logic selected(string name);
    return test_name == name || (test_name == "all" && name != "saturation");
  endfunction

  initial begin
    errors = 0;
    checks = 0;
    cycle = 0;
    pulses_seen = 0;
    snapshots_sent = 0;
    last_take_cycle = 0;
    takes_seen = 0;
    model_pending = 1'b0;
    model_draining = 1'b0;
    model_window_busy = 1'b0;
    drain_max = 0;
    records_sent = 0;
    pilots_sent = 0;
    collisions_sent = 0;
    traffic_on = 1'b0;
    flood_input = -1;
    paced_input = -1;
    same_bin_on = 1'b0;
    paced_phase = 1'b0;
    paced_pairs = 0;
    same_left = 0;
    takes_on_repeated_bin = 0;
    last_hit = '0;
    drop_pulses_seen = 0;
    for (int i = 0; i < NUM_DATA_INPUTS; i++) credit[i] = 0;
    traffic_defaults();
    drive_idle();
    host_idle();
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 40;
    idle(4);
    rst_n = 1'b1;
    @(negedge clk);

    if (selected("random")) test_random();
    if (selected("collisions")) test_collisions();
    if (selected("burst")) test_burst();
    if (selected("snapshot")) test_snapshot();
    if (selected("saturation")) test_saturation();
    if (selected("reset_mid")) test_reset_mid();
    if (selected("overflow")) test_overflow();
    if (selected("paced")) test_paced();
    if (selected("same_bin")) test_same_bin();

    idle(4);
    if (checks == 0) fail($sformatf("no check ran for test %s", test_name));
    $display("%0d records, %0d pilot events, %0d same-bin pairs, longest drain %0d cycles",
             records_sent, pilots_sent, collisions_sent, drain_max);
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED");
    end
    $finish;
  end

endmodule
