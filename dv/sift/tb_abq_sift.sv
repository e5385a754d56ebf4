// Sifting unit testbench: a slot-map-like record stream in, every output word,
// every count and the decoy tap checked against a reference model of the
// specification
module tb_abq_sift #(
    parameter int unsigned COUNT_W = 32
);
  import abq_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 2000000;
  localparam longint unsigned COUNT_MAX = (64'd1 << COUNT_W) - 1;
  localparam int LATENCY_MIN = 5;
  localparam int LATENCY_MAX = 7;
  localparam int END_OF_RUN_MAX = 9;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  abq_record_if in_rec ();
  abq_record_if out_rec ();
  abq_sift_ctl_if ctl ();
  abq_stats_ctl_if snapshot ();
  abq_decoy_tap_if tap ();

  abq_sift #(
      .COUNT_W(COUNT_W)
  ) u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .in      (in_rec),
      .out     (out_rec),
      .ctl     (ctl),
      .snapshot(snapshot),
      .tap     (tap)
  );

  always #1.302 clk = !clk;

  // ---------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------

  typedef struct {
    record_t word;
    int slot_class;
    bit frame_first;
    bit timed;
    longint arrival;
    int run_id;
    bit passed;
    bit run_last;
    longint end_at;
    longint pop_cycle;
  } expect_t;

  expect_t expected[$];

  // Group
  bit g_open;
  int g_mapped;
  int g_slot;
  int g_check;
  bit g_basis;
  bit g_bit;
  bit g_multi;
  bit g_mixed;
  bit g_squash;
  int g_class;

  // Decoy tap: closed groups with their class, basis and outcome, frame
  // starts and ends of run, in stream order, each due three cycles after
  // the input cycle that closed or carried it
  typedef enum {
    TAP_ITEM_EVENT,
    TAP_ITEM_SQUASHED,
    TAP_ITEM_DROPPED,
    TAP_ITEM_FRAME_START,
    TAP_ITEM_RUN_END
  } tap_item_e;

  typedef struct {
    tap_item_e item;
    int slot_class;
    int basis;
    longint due;
  } tap_expect_t;

  tap_expect_t tap_expected[$];
  longint tap_groups_seen;
  longint tap_marks_seen;

  // Open word
  bit w_open;
  int w_count;
  int w_check;
  int w_first;
  int w_last;
  int w_delta[3];
  int w_events[4];

  bit [31:0] generator;
  bit mark_seen;

  // Counts by the cycle they count in
  longint count_log[longint][SIFT_COUNTERS];
  longint interval_start;
  longint copy_count[SIFT_COUNTERS];
  longint total_count[SIFT_COUNTERS];

  longint cycle_number;
  bit bypass_now;
  int errors;
  bit in_reset;
  bit debug;

  // Figures
  longint words_out;
  longint events_out;
  longint raw_out;
  longint frames_out;
  longint latency_low;
  longint latency_high;
  longint bypass_cycles;
  longint end_of_run_worst;
  longint run_fall_cycle;
  bit run_fall_open;
  int run_fall_id;
  int queue_high;

  // Run state on the record path: falls at the input and the output, and
  // the end of a run the unit still holds
  int input_falls;
  int output_falls;
  bit out_run_before;
  int model_popped;
  longint gap_cycle;
  longint end_cycle;
  longint owed_until;
  longint owed_check;

  function automatic void add_count(longint cycle, int index, int amount);
    if (!count_log.exists(cycle)) begin
      for (int k = 0; k < SIFT_COUNTERS; k++) count_log[cycle][k] = 0;
    end
    count_log[cycle][index] += amount;
    total_count[index] += amount;
  endfunction

  function automatic void push_tap(tap_item_e item, int slot_class, int basis, longint cycle);
    tap_expect_t entry;
    entry.item = item;
    entry.slot_class = slot_class;
    entry.basis = basis;
    entry.due = cycle + 3;
    tap_expected.push_back(entry);
  endfunction

  function automatic void model_reset();
    expected.delete();
    tap_expected.delete();
    g_open = 0;
    w_open = 0;
    generator = 32'd1;
    mark_seen = 0;
    count_log.delete();
    interval_start = 0;
    for (int k = 0; k < SIFT_COUNTERS; k++) copy_count[k] = 0;
    run_fall_open = 0;
    input_falls = 0;
    output_falls = 0;
    out_run_before = 0;
    model_popped = 0;
    gap_cycle = -10;
    end_cycle = -10;
    owed_until = -10;
    owed_check = -10;
  endfunction

  // Output queue by the specification's rules: a word closed by the input of
  // cycle t can leave from t + 4, two a cycle, a frame start alone, the last
  // word of a run last in its cycle, and nothing in the cycle after it
  function automatic void model_pop(longint cycle);
    int taken;
    if (model_popped < expected.size() && expected[model_popped].passed) begin
      while (model_popped < expected.size() && expected[model_popped].passed) begin
        expected[model_popped].pop_cycle = cycle;
        model_popped++;
      end
      return;
    end
    if (gap_cycle == cycle) return;
    taken = 0;
    while (taken < 2 && model_popped < expected.size()
           && expected[model_popped].arrival + 4 <= cycle) begin
      expect_t entry;
      entry = expected[model_popped];
      if (taken == 1 && entry.frame_first) break;
      expected[model_popped].pop_cycle = cycle;
      model_popped++;
      taken++;
      if (entry.run_last) begin
        if (cycle >= entry.end_at + 3) gap_cycle = cycle + 1;
        break;
      end
      if (entry.frame_first) begin
        expected[model_popped].pop_cycle = cycle;
        model_popped++;
        break;
      end
    end
  endfunction

  // End of a run that reaches the unit: the run's last word is marked, and
  // an end with no word that meets the gap of the run before is shown after
  // it
  function automatic void model_end(longint cycle);
    end_cycle = cycle;
    if (expected.size() > 0 && expected[expected.size()-1].run_id == input_falls) begin
      expected[expected.size()-1].run_last = 1;
      expected[expected.size()-1].end_at = cycle;
    end else begin
      owed_check = cycle + 3;
    end
  endfunction

  function automatic bit [31:0] xorshift(bit [31:0] x);
    x = x ^ (x << 13);
    x = x ^ (x >> 17);
    x = x ^ (x << 5);
    return x;
  endfunction

  function automatic record_t sifted_word();
    record_t word;
    word = '0;
    word[63:60] = 4'd13;
    word[59:58] = 2'(w_count - 1);
    word[57:52] = 6'(w_check);
    word[51:36] = 16'(w_first);
    word[35:28] = 8'(w_delta[0]);
    word[27:20] = 8'(w_delta[1]);
    word[19:12] = 8'(w_delta[2]);
    word[11:9] = 3'(w_events[0]);
    word[8:6] = 3'(w_events[1]);
    word[5:3] = 3'(w_events[2]);
    word[2:0] = 3'(w_events[3]);
    return word;
  endfunction

  function automatic void push_word(record_t word, int slot_class, bit frame_first, bit timed,
                                    longint arrival);
    expect_t entry;
    entry.word = word;
    entry.slot_class = slot_class;
    entry.frame_first = frame_first;
    entry.timed = timed;
    entry.arrival = arrival;
    entry.run_id = input_falls;
    entry.passed = bypass_now;
    entry.run_last = 0;
    entry.end_at = 0;
    entry.pop_cycle = -1;
    expected.push_back(entry);
  endfunction

  function automatic void close_word(longint cycle);
    if (w_open) begin
      push_word(sifted_word(), 0, 0, 0, cycle);
      add_count(cycle + 2, SIFT_CNT_WORDS, 1);
      w_open = 0;
    end
  endfunction

  function automatic void add_event(int slot, int check, int bits, longint cycle);
    if (w_open && ((slot - w_last) & 16'hFFFF) >= 256) close_word(cycle);
    if (!w_open) begin
      w_open  = 1;
      w_count = 0;
      w_check = check;
      w_first = slot;
      for (int k = 0; k < 3; k++) w_delta[k] = 0;
      for (int k = 0; k < 4; k++) w_events[k] = 0;
    end else begin
      w_delta[w_count-1] = (slot - w_last) & 255;
    end
    w_events[w_count] = bits;
    w_count++;
    w_last = slot;
    events_out++;
    if (w_count == 4) close_word(cycle);
  endfunction

  function automatic void close_group(longint cycle);
    int basis;
    int bit_value;
    if (!g_open) return;
    g_open = 0;
    if (g_multi && !g_squash) begin
      add_count(cycle + 2, SIFT_CNT_MULTI_DROP, 1);
      push_tap(TAP_ITEM_DROPPED, g_class, g_basis, cycle);
      return;
    end
    basis = g_basis;
    bit_value = g_bit;
    if (g_multi) begin
      add_count(cycle + 2, SIFT_CNT_SQUASHED, 1);
      generator = xorshift(generator);
      bit_value = generator[0];
      if (g_mixed) basis = generator[1];
    end
    add_count(cycle + 2, SIFT_CNT_EVENTS0 + 2 * basis + bit_value, 1);
    push_tap(g_multi ? TAP_ITEM_SQUASHED : TAP_ITEM_EVENT, g_class, basis, cycle);
    add_event(g_slot, g_check, (int'(g_multi) << 2) | (basis << 1) | bit_value, cycle);
  endfunction

  function automatic bit window_holds(int phase, sift_window_t window);
    return phase >= int'(window.start) && phase < int'(window.stop);
  endfunction

  // One cycle of input, in stream order
  function automatic void model_cycle(longint cycle, bit run_now, logic [1:0] valid,
                                      record_t word[2], int mapped[2], bit covered[2],
                                    int slot_class[2],
                                    bit frame_start,
                                    sift_cfg_t cfg);
    bit any_record;
    any_record = 0;
    if (frame_start && valid == 2'b11) begin
      close_group(cycle);
      close_word(cycle);
      push_tap(TAP_ITEM_FRAME_START, 0, 0, cycle);
      push_word(word[0], slot_class[0], 1, !bypass_now, cycle);
      push_word(word[1], slot_class[1], 0, !bypass_now, cycle);
      any_record = 1;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        int input_id;
        sift_input_t setting;
        int phase;
        bit flagged;
        if (!valid[lane]) continue;
        input_id = int'(word[lane][63:60]);
        setting = cfg.map[input_id%8];
        phase = int'(word[lane][55:44]);
        flagged = (cfg.drop.unlocked && word[lane][56]) || (cfg.drop.afterpulse && word[lane][57])
            || (cfg.drop.in_marker && word[lane][58]) || (cfg.drop.out_of_gate && !word[lane][59]);
        if (!cfg.enable || setting.kind == SIFT_RAW) begin
          close_word(cycle);
          push_word(word[lane], slot_class[lane], 0, !bypass_now, cycle);
          any_record = 1;
        end else if (setting.kind == SIFT_DROP) begin
          add_count(cycle, SIFT_CNT_MODE_DROP, 1);
        end else if (!covered[lane]) begin
          add_count(cycle, SIFT_CNT_UNCOVERED, 1);
        end else if (flagged) begin
          add_count(cycle, SIFT_CNT_FLAG_DROP, 1);
        end else begin
          bit kept;
          bit bit_value;
          kept = 0;
          bit_value = 0;
          if (setting.kind == SIFT_FIXED) begin
            kept = window_holds(phase, cfg.accept);
            bit_value = setting.fixed_bit;
          end else if (window_holds(phase, cfg.early)) begin
            kept = 1;
            bit_value = 0;
          end else if (window_holds(phase, cfg.late)) begin
            kept = 1;
            bit_value = 1;
          end
          if (!kept) begin
            add_count(cycle, SIFT_CNT_INCONCLUSIVE, 1);
          end else begin
            any_record = 1;
            if (g_open && g_mapped == mapped[lane]) begin
              if (g_basis != setting.basis) begin
                g_mixed = 1;
                g_multi = 1;
              end
              if (g_bit != bit_value) g_multi = 1;
            end else begin
              close_group(cycle);
              g_open = 1;
              g_mapped = mapped[lane];
              g_slot = int'(word[lane][43:28]);
              g_check = int'(word[lane][5:0]);
              g_basis = setting.basis;
              g_bit = bit_value;
              g_multi = 0;
              g_mixed = 0;
              g_squash = cfg.squash;
              g_class = slot_class[lane];
            end
          end
        end
      end
    end

    // End of a run, once a cycle with RUN = 0 brings nothing to send
    if (!run_now && !any_record) begin
      close_group(cycle);
      close_word(cycle);
    end

    // A new seed mark reloads the generator after the cycle's groups
    if (cfg.seed_mark != mark_seen) generator = cfg.seed == 0 ? 32'd1 : cfg.seed;
    mark_seen = cfg.seed_mark;
  endfunction

  // Copy of the counts at a take: the cycles before the take cycle
  function automatic void model_take(longint take_cycle);
    for (int k = 0; k < SIFT_COUNTERS; k++) begin
      longint sum;
      sum = 0;
      foreach (count_log[cycle]) begin
        if (cycle >= interval_start && cycle < take_cycle) sum += count_log[cycle][k];
      end
      copy_count[k] = sum > longint'(COUNT_MAX) ? longint'(COUNT_MAX) : sum;
    end
    begin
      longint old_cycles[$];
      foreach (count_log[cycle]) begin
        if (cycle < take_cycle) old_cycles.push_back(cycle);
      end
      foreach (old_cycles[index]) count_log.delete(old_cycles[index]);
    end
    interval_start = take_cycle;
  endfunction

  // ---------------------------------------------------------------------
  // Stimulus: a slot-map-like stream
  // ---------------------------------------------------------------------

  typedef struct {
    bit frame_start;
    record_t word;
    int mapped;
    bit covered;
  } item_t;

  item_t pending[$];

  // Knobs
  int len_slots;
  int offset;
  int idle_percent;
  int multi_percent;
  int clicks_max;
  int far_percent;
  int held_percent;
  int uncovered_percent;
  int flag_percent;
  int frame_jump_percent;
  int raw_weight;
  int drop_weight;
  int fixed_weight;
  int bin_weight;
  int window_mode;
  int commit_percent;
  int seed_percent;
  int run_stop_percent;
  int take_percent;
  int squash_mode;
  int enable_percent;
  int edge_percent;
  bit one_lane;

  // Stream state
  longint frame_number;
  int slot;
  int mapped_now;
  int held_left;
  sift_cfg_t cfg_now;
  sift_cfg_t cfg_next;
  bit run_now;
  bit run_before;
  int run_off_left;
  int run_on_age;
  bit take_now;

  function automatic sift_window_t random_window();
    sift_window_t window;
    int start;
    int stop;
    start = $urandom_range(0, 4095);
    stop  = $urandom_range(0, 4096);
    if ($urandom_range(0, 3) == 0 && start < stop) begin
      start = stop;
    end
    window.start = 12'(start);
    window.stop  = 13'(stop);
    return window;
  endfunction

  function automatic sift_cfg_t random_cfg(sift_cfg_t previous);
    sift_cfg_t cfg;
    int total;
    cfg = previous;
    cfg.enable = $urandom_range(0, 99) < enable_percent;
    cfg.squash = squash_mode == 2 ? $urandom_range(0, 1) : squash_mode[0];
    cfg.drop = 4'($urandom_range(0, 15));
    if ($urandom_range(0, 1) == 0) cfg.drop = '0;
    total = raw_weight + drop_weight + fixed_weight + bin_weight;
    for (int i = 0; i < 8; i++) begin
      int pick;
      pick = $urandom_range(0, total - 1);
      if (pick < raw_weight) cfg.map[i].kind = SIFT_RAW;
      else if (pick < raw_weight + drop_weight) cfg.map[i].kind = SIFT_DROP;
      else if (pick < raw_weight + drop_weight + fixed_weight) cfg.map[i].kind = SIFT_FIXED;
      else cfg.map[i].kind = SIFT_TIME_BIN;
      cfg.map[i].basis = $urandom_range(0, 1);
      cfg.map[i].fixed_bit = $urandom_range(0, 1);
    end
    if (window_mode == 0) begin
      cfg.early  = '{stop: 13'd2048, start: 12'd0};
      cfg.late   = '{stop: 13'd4096, start: 12'd2048};
      cfg.accept = '{stop: 13'd4096, start: 12'd0};
    end else begin
      cfg.early  = random_window();
      cfg.late   = random_window();
      cfg.accept = random_window();
    end
    if ($urandom_range(0, 99) < seed_percent) begin
      cfg.seed = $urandom_range(0, 7) == 0 ? 32'd0 : $urandom();
      cfg.seed_mark = !cfg.seed_mark;
    end
    return cfg;
  endfunction

  function automatic record_t detection(int input_id, int phase, bit unlocked);
    record_flags_t flags;
    flags.in_gate = $urandom_range(0, 99) >= flag_percent;
    flags.in_marker = $urandom_range(0, 99) < flag_percent;
    flags.afterpulse = $urandom_range(0, 99) < flag_percent;
    flags.unlocked = unlocked || $urandom_range(0, 99) < flag_percent;
    return pack_detection(
        input_id_t'(input_id), flags, PHASE_W'(phase), SLOT_W'(slot), FRAME_W'(frame_number)
    );
  endfunction

  function automatic int random_phase();
    if ($urandom_range(0, 99) < edge_percent) begin
      return $urandom_range(0, 1) ? $urandom_range(0, 40) : $urandom_range(4055, 4095);
    end
    return $urandom_range(0, 4095);
  endfunction

  // The next pulse: a slot step, maybe a frame start, then its clicks
  function automatic void next_pulse();
    int step;
    int clicks;
    int order[8];
    bit uncovered;
    int phase;
    item_t item;

    step = $urandom_range(0, 99) < far_percent ? $urandom_range(200, 400) : $urandom_range(1, 12);
    if ($urandom_range(0, 99) < frame_jump_percent) step = len_slots;
    if (held_left > 0) begin
      // Held stretch: the mapped slot moves on, the slot in frame stays
      held_left--;
      mapped_now = (mapped_now + $urandom_range(1, 3)) % len_slots;
    end else begin
      if ($urandom_range(0, 99) < held_percent) held_left = $urandom_range(1, 6);
      if (slot + step >= len_slots) begin
        item.frame_start = 1;
        frame_number++;
        item.word = pack_frame_first(1'b0, 1'b0, FRAME_W'(frame_number));
        item.mapped = 0;
        item.covered = 0;
        pending.push_back(item);
        item.word = {4'hF, 1'b1, 59'($urandom())};
        pending.push_back(item);
        slot = (slot + step) % len_slots;
      end else begin
        slot += step;
      end
      mapped_now = (slot + offset) % len_slots;
    end

    clicks = 1;
    if ($urandom_range(0, 99) < multi_percent) clicks = $urandom_range(2, clicks_max);
    for (int i = 0; i < 8; i++) order[i] = i;
    order.shuffle();
    uncovered = $urandom_range(0, 99) < uncovered_percent;
    phase = random_phase();
    for (int c = 0; c < clicks; c++) begin
      item.frame_start = 0;
      if (uncovered) begin
        item.word = detection(order[c], 0, 1'b1);
        item.mapped = len_slots - 1;
        item.covered = 0;
      end else begin
        item.word = detection(order[c], $urandom_range(0, 3) == 0 ? random_phase() : phase, 1'b0);
        item.mapped = mapped_now;
        item.covered = 1;
      end
      pending.push_back(item);
    end
  endfunction

  logic [1:0] drive_valid;
  record_t drive_word[2];
  int drive_class[2];
  int drive_mapped[2];
  bit drive_covered[2];
  bit drive_frame_start;
  bit stimulus_on;

  // The slot map sends in a cycle only when RUN was 1 in the cycle before
  function automatic void build_cycle();
    drive_valid = '0;
    drive_frame_start = 0;
    for (int lane = 0; lane < 2; lane++) begin
      drive_word[lane] = {$urandom(), $urandom()};
      drive_mapped[lane] = $urandom_range(0, 65535);
      drive_covered[lane] = $urandom_range(0, 1);
    end
    if (!stimulus_on || !run_before || $urandom_range(0, 99) < idle_percent) return;
    if (pending.size() == 0) next_pulse();
    if (pending[0].frame_start) begin
      drive_valid = 2'b11;
      drive_frame_start = 1;
      for (int lane = 0; lane < 2; lane++) begin
        item_t item;
        item = pending.pop_front();
        drive_word[lane] = item.word;
        drive_mapped[lane] = 0;
        drive_covered[lane] = 0;
      end
      // Commit at the frame start
      if ($urandom_range(0, 99) < commit_percent) cfg_now = random_cfg(cfg_now);
      return;
    end
    for (int lane = 0; lane < 2; lane++) begin
      item_t item;
      if (lane == 1 && one_lane) break;
      if (pending.size() == 0 && lane == 1 && $urandom_range(0, 1) == 0) next_pulse();
      if (pending.size() == 0 || pending[0].frame_start) break;
      item = pending.pop_front();
      drive_valid[lane] = 1;
      drive_word[lane] = item.word;
      drive_mapped[lane] = item.mapped;
      drive_covered[lane] = item.covered;
    end
  endfunction

  // ---------------------------------------------------------------------
  // Drive, model and check
  // ---------------------------------------------------------------------

  bit held_before;
  bit bypass_expected;
  bit bypass_check;
  bit busy_due;
  bit busy_check;
  bit active_due;
  bit active_check;
  bit run_seen_model;
  bit run_seen_check;
  logic [1:0] in_valid_now;
  logic [1:0] input_valid_before;
  bit in_frame_start_now;
  bit frame_start_before;
  record_t in_word_now[2];
  record_t input_word_before[2];
  logic [SLOT_W-1:0] in_mapped_now[2];
  logic [SLOT_W-1:0] input_mapped_before[2];
  bit in_covered_now[2];
  bit input_covered_before[2];
  logic [DECOY_CLASS_W-1:0] in_class_now[2];
  logic [DECOY_CLASS_W-1:0] input_class_before[2];
  logic [1:0] valid_now;
  bit force_take;
  longint last_busy_cycle;

  always @(posedge clk) begin
    #0.1;
    cycle_number++;
    // The stats unit's take comes the cycle after the take cycle, and the
    // copy reads in the cycle after the take
    if (take_now && !in_reset) model_take(cycle_number - 2);
    take_now   = force_take || (stimulus_on && $urandom_range(0, 999) < take_percent);
    force_take = 0;

    // RUN: the register, and the slot map's gate one cycle behind
    run_before = run_now;
    run_on_age = run_now ? run_on_age + 1 : 0;
    if (stimulus_on && run_now && run_on_age >= 2 && $urandom_range(0, 9999) < run_stop_percent)
    begin
      run_now = 0;
      run_off_left = $urandom_range(1, 40);
    end else if (!run_now && run_off_left > 0) begin
      run_off_left--;
      if ($urandom_range(0, 3) == 0) cfg_now = random_cfg(cfg_now);
    end else if (!run_now && stimulus_on) begin
      run_now = 1;
    end

    build_cycle();

    in_rec.valid = drive_valid;
    in_rec.frame_start = drive_frame_start;
    for (int lane = 0; lane < 2; lane++) begin
      in_rec.word[lane] = drive_word[lane];
      in_rec.mapped_slot[lane] = SLOT_W'(drive_mapped[lane]);
      in_rec.covered[lane] = drive_covered[lane];
    end
    in_rec.sift_cfg = cfg_now;
    in_rec.run = run_before;
    for (int lane = 0; lane < 2; lane++) begin
      drive_class[lane] = $urandom_range(0, DECOY_CLASSES - 1);
      in_rec.slot_class[lane] = DECOY_CLASS_W'(drive_class[lane]);
    end
    in_rec.restart = 1'b0;
    in_rec.reconfig = 1'b0;
    in_rec.decoy_cfg = DECOY_CFG_RESET;
    snapshot.take = take_now;

    // What the output register holds now was sent in the cycle before
    busy_check = busy_due;
    active_check = active_due;
    run_seen_check = run_seen_model;
    bypass_check = bypass_expected && !in_reset;
    input_valid_before = in_valid_now;
    frame_start_before = in_frame_start_now;
    for (int lane = 0; lane < 2; lane++) begin
      input_word_before[lane] = in_word_now[lane];
      input_mapped_before[lane] = in_mapped_now[lane];
      input_covered_before[lane] = in_covered_now[lane];
      input_class_before[lane] = in_class_now[lane];
    end
    in_valid_now = drive_valid;
    in_frame_start_now = drive_frame_start;
    for (int lane = 0; lane < 2; lane++) begin
      in_word_now[lane] = drive_word[lane];
      in_mapped_now[lane] = SLOT_W'(drive_mapped[lane]);
      in_covered_now[lane] = drive_covered[lane];
      in_class_now[lane] = in_rec.slot_class[lane];
    end

    if (!in_reset) begin
      if (owed_check == cycle_number && gap_cycle == cycle_number) owed_until = cycle_number + 2;
      held_before = model_popped < expected.size() || g_open || w_open
          || cycle_number <= end_cycle + 3 || cycle_number == gap_cycle || cycle_number <= owed_until;
      if (debug) begin
        $display("cycle %0d unpopped %0d g %0d w %0d valid %b run %0d", cycle_number,
                 expected.size() - model_popped, g_open, w_open, drive_valid, run_before);
      end
      bypass_expected = !held_before && !cfg_now.enable;
      bypass_now = bypass_expected;
      busy_due = held_before || (!bypass_expected && (|drive_valid || (run_seen_model && !run_before)));
      active_due = cfg_now.enable;
      if (!run_now && run_before) begin
        run_fall_cycle = cycle_number;
        run_fall_open  = 1;
        run_fall_id = input_falls;
      end
      model_cycle(cycle_number, run_before, drive_valid, drive_word, drive_mapped, drive_covered,
            drive_class, drive_frame_start, cfg_now);
      if (run_seen_model && !run_before) begin
        if (!bypass_expected) model_end(cycle_number);
        push_tap(TAP_ITEM_RUN_END, 0, 0, cycle_number);
        input_falls++;
      end
      model_pop(cycle_number);
    end
    run_seen_model = in_reset ? 1'b0 : run_before;
  end

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle_number, what);
  endfunction

  always @(negedge clk) begin
    if (!in_reset && rst_n) begin
      check_output();
      check_tap();
      check_status();
      for (int k = 0; k < SIFT_COUNTERS; k++) begin
        if (longint'(ctl.counts[k]) != copy_count[k]) begin
          fail($sformatf("count %0d reads %0d, model %0d", k, ctl.counts[k], copy_count[k]));
        end
      end
    end
  end

  task automatic check_output();
    if (out_rec.valid[1] && !out_rec.valid[0]) fail("lane 1 valid without lane 0");
    if (out_rec.frame_start && out_rec.valid != 2'b11) fail("frame start without both lanes");
    if (out_rec.valid != '0 && !out_rec.run) fail("a word left with the run state low");
    if (bypass_check) begin
      bypass_cycles++;
      if (out_rec.valid !== input_valid_before || out_rec.frame_start !== frame_start_before)
        fail("a cycle that is not sifted did not pass through in one cycle");
      for (int lane = 0; lane < 2; lane++) begin
        if (input_valid_before[lane] && (out_rec.word[lane] !== input_word_before[lane]
            || out_rec.mapped_slot[lane] !== input_mapped_before[lane]
            || out_rec.covered[lane] !== input_covered_before[lane]
            || out_rec.slot_class[lane] !== input_class_before[lane]))
          fail("a record that is not sifted changed on its way through");
      end
    end

    // The run state falls once per end of run at the input, after the run's
    // last word
    if (out_run_before && !out_rec.run) begin
      if (output_falls >= input_falls) fail("the run state fell with no end of run at the input");
      foreach (expected[index]) begin
        if (expected[index].run_id <= output_falls) begin
          fail($sformatf("the run state fell before word %h of its run", expected[index].word));
          break;
        end
      end
      output_falls++;
    end
    out_run_before = out_rec.run;
    for (int lane = 0; lane < 2; lane++) begin
      expect_t entry;
      if (!out_rec.valid[lane]) continue;
      if (expected.size() == 0) begin
        fail($sformatf("unexpected word %h on lane %0d", out_rec.word[lane], lane));
        continue;
      end
      entry = expected.pop_front();
      if (model_popped == 0) begin
        fail($sformatf("word %h left before the model's queue let it", entry.word));
      end else begin
        model_popped--;
      end
      if (entry.pop_cycle + 1 != cycle_number) begin
        fail($sformatf("word %h left at cycle %0d, the model's queue at %0d", entry.word,
                       cycle_number, entry.pop_cycle + 1));
      end
      if (entry.run_id != output_falls) begin
        fail($sformatf("word %h of run %0d left after %0d falls of the run state", entry.word,
                       entry.run_id, output_falls));
      end
      if (out_rec.word[lane] !== entry.word) begin
        fail($sformatf("lane %0d word %h, model %h", lane, out_rec.word[lane], entry.word));
      end
      if (out_rec.slot_class[lane] !== DECOY_CLASS_W'(entry.slot_class)) begin
        fail($sformatf(
             "lane %0d word %h left with class %0d, model %0d",
             lane,
             entry.word,
             out_rec.slot_class[lane],
             entry.slot_class
             ));
      end
      if (entry.frame_first && !(lane == 0 && out_rec.frame_start)) begin
        fail("frame start not on lane 0 of a frame-start cycle");
      end
      if (lane == 0 && out_rec.frame_start && !entry.frame_first) begin
        fail("frame-start cycle does not begin with a frame start");
      end
      if (out_rec.word[lane][63:60] == 4'd13) words_out++;
      else if (out_rec.word[lane][63:60] == 4'hF) frames_out++;
      else raw_out++;
      if (entry.timed) begin
        longint latency;
        latency = cycle_number - entry.arrival;
        if (latency < latency_low) latency_low = latency;
        if (latency > latency_high) latency_high = latency;
        if (latency < LATENCY_MIN || latency > LATENCY_MAX) begin
          fail($sformatf("record left %0d cycles after it arrived", latency));
        end
      end
    end
    if (expected.size() > queue_high) queue_high = expected.size();
  endtask

  // The tap in its cycle: the groups on lanes 0 and 1, then a frame start or
  // the end of a run, each the next the model expects and due now
  function automatic void tap_next(tap_item_e item, int slot_class, int basis);
    tap_expect_t entry;
    if (tap_expected.size() == 0 || tap_expected[0].due > cycle_number) begin
      fail($sformatf(
           "tap item %s (class %0d basis %0d) the model does not expect now",
           item.name(),
           slot_class,
           basis
           ));
      return;
    end
    entry = tap_expected.pop_front();
    if (entry.due != cycle_number || entry.item != item || entry.slot_class != slot_class
        || (item <= TAP_ITEM_DROPPED && entry.basis != basis)) begin
      fail($sformatf(
           "tap item %s class %0d basis %0d, model %s class %0d basis %0d due at %0d",
           item.name(),
           slot_class,
           basis,
           entry.item.name(),
           entry.slot_class,
           entry.basis,
           entry.due
           ));
    end
  endfunction

  task automatic check_tap();
    if (tap.valid[1] && !tap.valid[0]) fail("tap lane 1 valid without lane 0");
    if (tap.frame_start && tap.run_end) fail("tap frame start and end of run in one cycle");
    for (int lane = 0; lane < 2; lane++) begin
      tap_item_e item;
      if (!tap.valid[lane]) continue;
      case (tap.kind[lane].name())
        "TAP_EVENT": item = TAP_ITEM_EVENT;
        "TAP_SQUASHED": item = TAP_ITEM_SQUASHED;
        "TAP_DROPPED": item = TAP_ITEM_DROPPED;
        default: begin
          fail($sformatf("tap lane %0d kind %0d is no kind", lane, tap.kind[lane]));
          item = TAP_ITEM_DROPPED;
        end
      endcase
      tap_groups_seen++;
      tap_next(item, int'(tap.slot_class[lane]), int'(tap.basis[lane]));
    end
    if (tap.frame_start) begin
      tap_marks_seen++;
      tap_next(TAP_ITEM_FRAME_START, 0, 0);
    end
    if (tap.run_end) begin
      tap_marks_seen++;
      tap_next(TAP_ITEM_RUN_END, 0, 0);
    end
    if (tap_expected.size() > 0 && tap_expected[0].due < cycle_number) begin
      fail($sformatf(
           "tap item %s due at %0d never came", tap_expected[0].item.name(), tap_expected[0].due));
      void'(tap_expected.pop_front());
    end
  endtask

  task automatic check_status();
    bit busy_expected;
    // BUSY shows what the unit held or took in the cycle before. A group
    // that closes with nothing to send (a dropped multi-click) is still held
    // for the two cycles it takes to close it.
    busy_expected = busy_check;
    if (busy_expected) last_busy_cycle = cycle_number;
    if (busy_expected && !ctl.busy) fail("idle while the model holds a record, group or word");
    if (!busy_expected && ctl.busy && cycle_number - last_busy_cycle > 3) begin
      fail("busy with nothing held");
    end
    if (ctl.active !== active_check) fail("active is not the committed enable");
    if (ctl.run_seen !== run_seen_check) fail("the run state seen is not the input's");
    if (run_fall_open && input_falls > run_fall_id
        && (expected.size() == 0 || expected[0].run_id > run_fall_id)) begin
      longint took;
      took = cycle_number - run_fall_cycle;
      if (took > end_of_run_worst) end_of_run_worst = took;
      if (took > END_OF_RUN_MAX) fail($sformatf("last word left %0d cycles after RUN fell", took));
      run_fall_open = 0;
    end
  endtask

  // ---------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------

  task automatic wait_cycles(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic do_reset(int cycles);
    in_reset = 1;
    @(posedge clk);
    #0.05;
    rst_n = 0;
    cfg_now = '0;
    cfg_now.drop = 4'b0111;
    cfg_now.early = '{stop: 13'd2048, start: 12'd0};
    cfg_now.late = '{stop: 13'd4096, start: 12'd2048};
    cfg_now.accept = '{stop: 13'd4096, start: 12'd0};
    cfg_now.seed = 32'd1;
    run_now = 0;
    run_before = 0;
    run_off_left = 0;
    run_on_age = 0;
    in_valid_now = '0;
    in_frame_start_now = 0;
    busy_due = 0;
    active_due = 0;
    bypass_expected = 0;
    take_now = 0;
    force_take = 0;
    pending.delete();
    model_reset();
    repeat (cycles) @(posedge clk);
    #0.05;
    rst_n = 1;
    in_reset = 0;
  endtask

  task automatic default_knobs();
    len_slots = 1024;
    offset = 0;
    idle_percent = 20;
    multi_percent = 30;
    clicks_max = 4;
    far_percent = 3;
    held_percent = 2;
    uncovered_percent = 2;
    flag_percent = 3;
    frame_jump_percent = 1;
    raw_weight = 1;
    drop_weight = 1;
    fixed_weight = 3;
    bin_weight = 3;
    window_mode = 0;
    commit_percent = 50;
    seed_percent = 20;
    run_stop_percent = 0;
    take_percent = 5;
    squash_mode = 2;
    enable_percent = 90;
    edge_percent = 0;
    one_lane = 0;
  endtask

  task automatic run_traffic(int cycles);
    stimulus_on = 1;
    run_now = 1;
    wait_cycles(cycles);
  endtask

  // Stop the stream, end the run and let the unit drain
  task automatic drain();
    stimulus_on = 0;
    wait_cycles(4);
    run_now = 0;
    wait_cycles(40);
    if (expected.size() != 0) fail($sformatf("%0d words never left", expected.size()));
    if (tap_expected.size() != 0) fail($sformatf("%0d tap items never came", tap_expected.size()));
    if (ctl.busy) fail("busy after the drain");
    if (output_falls != input_falls) begin
      fail($sformatf("the run state fell %0d times at the output for %0d ends of run", output_falls,
                     input_falls));
    end
    if (out_rec.run) fail("the run state is still high after the drain");
  endtask

  task automatic start_sifting();
    cfg_now = random_cfg(cfg_now);
    cfg_now.enable = 1;
  endtask

  string test_name;

  initial begin
    errors = 0;
    cycle_number = 0;
    stimulus_on = 0;
    latency_low = 1000;
    latency_high = 0;
    end_of_run_worst = 0;
    queue_high = 0;
    frame_number = 0;
    slot = 0;
    mapped_now = 0;
    held_left = 0;
    in_rec.valid = '0;
    in_rec.frame_start = 0;
    in_rec.word = '0;
    in_rec.mapped_slot = '0;
    in_rec.covered = '0;
    in_rec.sift_cfg = '0;
    in_rec.run = 0;
    in_rec.slot_class = '0;
    in_rec.restart = 0;
    in_rec.reconfig = 0;
    in_rec.decoy_cfg = DECOY_CFG_RESET;
    snapshot.take = 0;
    for (int k = 0; k < SIFT_COUNTERS; k++) total_count[k] = 0;
    default_knobs();
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    debug = $test$plusargs("debug");
    do_reset(4);
    case (test_name)
      "kinds": begin
        // Every kind and bit source, single clicks
        multi_percent = 0;
        squash_mode = 0;
        enable_percent = 100;
        window_mode = 1;
        flag_percent = 10;
        uncovered_percent = 10;
        start_sifting();
        run_traffic(20000);
      end
      "multi_drop": begin
        multi_percent = 70;
        clicks_max = 8;
        squash_mode = 0;
        enable_percent = 100;
        start_sifting();
        cfg_now.squash = 0;
        run_traffic(20000);
      end
      "multi_squash": begin
        multi_percent = 70;
        clicks_max = 8;
        squash_mode = 1;
        enable_percent = 100;
        seed_percent = 40;
        start_sifting();
        cfg_now.squash = 1;
        run_traffic(20000);
      end
      "interleave": begin
        // Eight clicks of one slot with raw and drop-mode inputs among them
        multi_percent = 100;
        clicks_max = 8;
        raw_weight = 2;
        drop_weight = 2;
        enable_percent = 100;
        idle_percent = 0;
        start_sifting();
        run_traffic(20000);
      end
      "delta": begin
        far_percent = 40;
        len_slots = 65536;
        frame_jump_percent = 0;
        enable_percent = 100;
        start_sifting();
        run_traffic(20000);
      end
      "full_words": begin
        multi_percent = 0;
        raw_weight = 0;
        drop_weight = 0;
        idle_percent = 0;
        flag_percent = 0;
        uncovered_percent = 0;
        enable_percent = 100;
        start_sifting();
        cfg_now.drop = '0;
        run_traffic(20000);
      end
      "frames": begin
        len_slots = 256;
        frame_jump_percent = 20;
        commit_percent = 100;
        enable_percent = 50;
        start_sifting();
        run_traffic(30000);
      end
      "held": begin
        held_percent = 30;
        uncovered_percent = 20;
        enable_percent = 100;
        offset = 100;
        start_sifting();
        run_traffic(20000);
      end
      "run_stop": begin
        run_stop_percent = 30;
        enable_percent   = 80;
        start_sifting();
        run_traffic(40000);
      end
      "seeds": begin
        multi_percent = 80;
        squash_mode = 1;
        seed_percent = 100;
        commit_percent = 100;
        len_slots = 256;
        enable_percent = 100;
        run_stop_percent = 10;
        start_sifting();
        cfg_now.squash = 1;
        run_traffic(30000);
      end
      "windows": begin
        // Pulses near both slot edges, windows random and sometimes empty
        window_mode = 1;
        edge_percent = 60;
        enable_percent = 100;
        multi_percent = 50;
        start_sifting();
        run_traffic(20000);
      end
      "disabled": begin
        // Sifting off: the stream passes unchanged and in the same cycle
        enable_percent   = 0;
        run_stop_percent = 10;
        run_traffic(20000);
        if (bypass_cycles < 19000) fail($sformatf("only %0d cycles passed through", bypass_cycles));
      end
      "counters": begin
        take_percent = 200;
        run_stop_percent = 10;
        start_sifting();
        run_traffic(30000);
      end
      "saturation": begin
        take_percent = 0;
        idle_percent = 0;
        multi_percent = 60;
        clicks_max = 3;
        enable_percent = 100;
        drop_weight = 2;
        flag_percent = 20;
        uncovered_percent = 20;
        window_mode = 1;
        start_sifting();
        run_traffic(40000);
        force_take = 1;
        wait_cycles(3);
      end
      "reset_mid": begin
        for (int round = 0; round < 6; round++) begin
          start_sifting();
          run_traffic($urandom_range(500, 3000));
          do_reset($urandom_range(1, 4));
        end
        start_sifting();
        run_traffic(3000);
      end
      "burst": begin
        // Raw records packed two a cycle after open words, and dense frames
        idle_percent = 0;
        raw_weight = 3;
        len_slots = 256;
        frame_jump_percent = 30;
        multi_percent = 20;
        enable_percent = 100;
        start_sifting();
        run_traffic(30000);
      end
      default: begin
        run_stop_percent = 3;
        held_percent = 5;
        far_percent = 5;
        window_mode = $urandom_range(0, 1);
        len_slots = 256 * $urandom_range(1, 4);
        start_sifting();
        run_traffic(40000);
      end
    endcase
    drain();
    $display("FIGURE words %0d events %0d raw %0d frame_words %0d bypass_cycles %0d", words_out,
             events_out, raw_out, frames_out, bypass_cycles);
    $display("FIGURE latency %0d to %0d cycles, end of run %0d cycles, model backlog %0d",
             latency_low, latency_high, end_of_run_worst, queue_high);
    $display("FIGURE tap groups %0d, frame starts and ends of run %0d", tap_groups_seen,
             tap_marks_seen);
    $display("FIGURE counts events %0d %0d %0d %0d squashed %0d multi_drop %0d flag %0d",
             total_count[0], total_count[1], total_count[2], total_count[3], total_count[4],
             total_count[5], total_count[6]);
    $display("FIGURE counts uncovered %0d inconclusive %0d mode_drop %0d words %0d",
             total_count[7], total_count[8], total_count[9], total_count[10]);
    if (test_name == "saturation") begin
      for (int k = 0; k < SIFT_COUNTERS; k++) begin
        if (total_count[k] > longint'(COUNT_MAX) && ctl.counts[k] != SIFT_COUNTER_W'(COUNT_MAX)) begin
          fail($sformatf("count %0d did not saturate", k));
        end
      end
    end
    if (test_name != "disabled" && words_out == 0) fail("no sifted word was sent");
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: test ran past %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
