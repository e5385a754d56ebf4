// Gate generator testbench: epochs, count, hits and settings driven directly,
// every port cycle checked against a reference model of the specification
module tb_abq_gate_gen #(
    parameter int unsigned COUNT_W = 32
);
  import abq_pkg::*;

  localparam int unsigned INPUTS = NUM_DATA_INPUTS;
  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam longint unsigned MASK48 = 64'hFFFF_FFFF_FFFF;
  localparam logic [127:0] MASK82 = (128'd1 << 82) - 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  coarse_t count;

  abq_epoch_if epoch ();
  abq_raw_event_if raw[NUM_INPUTS] ();
  abq_stats_ctl_if snapshot ();
  abq_gate_ctl_if ctl ();

  logic [INPUTS-1:0][GATES_PER_CYCLE-1:0] gate_valid;
  logic [INPUTS-1:0][GATES_PER_CYCLE-1:0][FINE_W-1:0] gate_code;
  logic [INPUTS-1:0][GATE_WIDTH_W-1:0] gate_width;

  abq_gate_gen #(
      .COUNT_W(COUNT_W)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .count     (count),
      .epoch     (epoch),
      .raw       (raw),
      .snapshot  (snapshot),
      .ctl       (ctl),
      .gate_valid(gate_valid),
      .gate_code (gate_code),
      .gate_width(gate_width)
  );

  always #1.302 clk = !clk;

  // Settings, as the register file holds them
  typedef struct {
    bit enable;
    int pitch;
    int offset;
    bit [7:0] mask;
    int holdoff;
    int min_gap;
    int delay[INPUTS];
    int width[INPUTS];
  } settings_t;

  settings_t set_now;

  // Raw hits and the pilot input
  bit [INPUTS-1:0] hit_now;
  coarse_t hit_coarse_now[INPUTS];

  for (genvar i = 0; i < NUM_INPUTS; i++) begin : g_raw
    if (i < INPUTS) begin : g_data
      assign raw[i].valid = hit_now[i];
      assign raw[i].hit.coarse = hit_coarse_now[i];
      assign raw[i].hit.code = '0;
    end else begin : g_pilot
      assign raw[i].valid = 1'b0;
      assign raw[i].hit = '0;
    end
    assign raw[i].tables_ready = 1'b1;
    assign raw[i].busy = 1'b0;
  end

  always_comb begin
    ctl.enable = set_now.enable;
    ctl.pitch_log2 = 4'(set_now.pitch);
    ctl.offset = 8'(set_now.offset);
    ctl.mask = set_now.mask;
    ctl.holdoff = 16'(set_now.holdoff);
    ctl.min_gap = 16'(set_now.min_gap);
    for (int i = 0; i < INPUTS; i++) begin
      ctl.delay[i] = 18'(set_now.delay[i]);
      ctl.width[i] = 16'(set_now.width[i]);
    end
  end

  // ---------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------

  typedef struct {
    logic [81:0] fixed_time;
    logic [31:0] period;
    logic [31:0] recip;
    int number;
    longint cycle;
  } epoch_t;

  typedef struct {
    int pitch;
    int offset;
    bit mask;
    int gap;
    int delay;
    int width;
  } pattern_t;

  typedef struct {
    longint taken_cycle;
    int code;
    int width;
  } pending_t;

  typedef struct {
    longint arrive;
    longint window_end;
    bit open;
  } window_t;

  // History, indexed by cycle number
  settings_t set_history[$];
  longint count_history[$];
  epoch_t epochs[$];
  int epochs_published;

  // Unit state
  longint cycle_number;
  bit model_enable_q;
  bit model_running;
  bit model_starting;
  bit model_blocked;
  longint start_cycle;
  int use_index;

  // Input state
  longint gate_k[INPUTS];
  int gate_j[INPUTS];
  bit gate_locked[INPUTS];
  bit gate_stale[INPUTS];
  int lock_epoch[INPUTS];
  pattern_t lock_pattern[INPUTS];
  pattern_t committed_set[INPUTS];
  bit skip_phase[INPUTS];
  bit skip_took[INPUTS];
  bit seen_moved[INPUTS];
  longint multi_boundary;
  longint commits;
  longint switch_after_take;
  longint boundary_same_cycle;
  longint boundary_cycle_before;
  longint boundary_cycle_after;
  longint replaced;
  longint bound_misses;
  bit check_bound;
  longint last_first_cycle[INPUTS];
  int seen_changes[INPUTS];
  bit prev_valid[INPUTS];
  longint prev_time[INPUTS];
  pending_t pending[INPUTS][$];
  window_t windows[INPUTS][$];
  int expected_width[INPUTS];

  // Counts: gates, held, late and skipped
  localparam int KINDS = 4;
  longint live_count[INPUTS][KINDS];
  longint snap_count[INPUTS][KINDS];
  longint snap_due;
  longint snap_pending[INPUTS][KINDS];
  bit late_pulse_expected;
  bit late_pulse_next;

  int errors;
  longint gates_seen;
  longint gates_held;
  longint gates_late;
  longint gates_skipped;
  longint two_per_cycle;
  longint reaches_lost;

  function automatic int pitch_used(int pitch);
    if (pitch < GATE_PITCH_MIN) return GATE_PITCH_MIN;
    if (pitch > GATE_PITCH_MAX) return GATE_PITCH_MAX;
    return pitch;
  endfunction

  function automatic pattern_t pattern_of(settings_t s, int i);
    pattern_t p;
    p.pitch = pitch_used(s.pitch);
    p.offset = s.offset % (1 << p.pitch);
    p.mask = s.mask[i];
    p.gap = s.min_gap < GATE_GAP_FLOOR ? GATE_GAP_FLOOR : s.min_gap;
    p.delay = int'(signed'(18'(s.delay[i])));
    p.width = s.width[i];
    return p;
  endfunction

  function automatic settings_t seen_at(longint n);
    longint index;
    index = n - SEEN_LAG;
    if (index < 0) index = 0;
    return set_history[index];
  endfunction

  localparam int SEEN_LAG = 6;

  // T = ({E, f} + (256 (k - r) + s_j) T_r + D 2^22) >> 22, modulo 2^60
  function automatic longint gate_time(epoch_t ep, longint k, int j, pattern_t p);
    logic signed [127:0] slot;
    logic signed [127:0] sum;
    slot = 128'(256 * (k - ep.number) + p.offset + j * (1 << p.pitch));
    sum = $signed({46'd0, ep.fixed_time}) + slot * $signed({96'd0, ep.period})
        + ($signed(128'(p.delay)) <<< 22);
    sum = sum & MASK82;
    return longint'(sum >> 22);
  endfunction

  function automatic longint emission(longint t);
    return ((t >> 12) - GATE_LEAD) & MASK48;
  endfunction

  // Signed distance a - b on the 48-bit count
  function automatic longint count_distance(longint a, longint b);
    longint d;
    d = (a - b) & MASK48;
    if (d >= (64'd1 << 47)) d = d - (64'd1 << 48);
    return d;
  endfunction

  function automatic longint time_distance(longint a, longint b);
    longint d;
    d = (a - b) & ((64'd1 << 60) - 1);
    if (d >= (64'd1 << 59)) d = d - (64'd1 << 60);
    return d;
  endfunction

  // -1,024 <= (E >> 12) - c < 1,024 on the 48-bit count
  function automatic bit in_reach(epoch_t ep, longint c);
    longint d;
    d = count_distance(longint'(ep.fixed_time >> 34), c & MASK48);
    return d >= -1024 && d < 1024;
  endfunction

  function automatic int epoch_in_use(longint n);
    int found;
    found = -1;
    foreach (epochs[e]) begin
      if (epochs[e].cycle + GATE_EPOCH_DELAY <= n) found = e;
    end
    return found;
  endfunction

  task automatic model_start(longint n);
    epoch_t ep;
    settings_t s;
    ep = epochs[use_index];
    s = seen_at(n);
    for (int i = 0; i < INPUTS; i++) begin
      pattern_t p;
      bit found;
      p = pattern_of(s, i);
      found = 0;
      for (longint k = ep.number - 1; k <= ep.number + 2 && !found; k++) begin
        for (int j = 0; j < (256 >> p.pitch) && !found; j++) begin
          if (count_distance(emission(gate_time(ep, k, j, p)), count_history[n] + GATE_LOOK) >= 0)
              begin
            found = 1;
            gate_k[i] = k;
            gate_j[i] = j;
          end
        end
      end
      if (!found) begin
        gate_k[i] = ep.number + 3;
        gate_j[i] = 0;
      end
      gate_locked[i] = gate_j[i] != 0;
      gate_stale[i] = 0;
      if (debug) $display("start cycle %0d count %0d input %0d epoch %0d k %0d j %0d pitch %0d offset %0d", n,
                          count_history[n], i, ep.number, gate_k[i], gate_j[i], p.pitch, p.offset);
      lock_epoch[i] = use_index;
      lock_pattern[i] = p;
      committed_set[i] = p;
      skip_phase[i] = 0;
      skip_took[i] = 0;
      seen_moved[i] = 0;
      prev_valid[i] = 0;
    end
  endtask

  function automatic bit seen_changed(longint n, int i);
    if (n < 1) return 0;
    return pattern_of(seen_at(n), i) != pattern_of(seen_at(n - 1), i);
  endfunction

  // The bound of the specification: a gate taken in cycle n belongs to a set
  // seen in one of the cycles n - 39 to n
  function automatic bit within_bound(longint n, int i, pattern_t p);
    for (longint m = n - 39; m <= n; m++) begin
      if (m >= 0 && pattern_of(seen_at(m), i) == p) return 1;
    end
    return 0;
  endfunction

  // One input's gates in cycle n. A period takes the set seen when its first
  // gate is handled. From a boundary after which the seen set moved (a switch)
  // until the input has taken a gate and then waits, gates that would be
  // dropped are skipped.
  task automatic model_handle(int i, longint n, output int late, output int skipped);
    longint c;
    int handled;
    int boundaries;
    bit took;
    boundaries = 0;
    late = 0;
    skipped = 0;
    c = count_history[n];
    handled = 0;
    took = 0;
    while (handled < 3) begin
      epoch_t ep;
      pattern_t p;
      longint t;
      longint e;
      longint distance;
      bit first_now;
      bit stale;
      bit refused;
      first_now = !gate_locked[i];
      if (first_now) begin
        ep = epochs[use_index];
        if (gate_k[i] - ep.number > 2) begin
          if (skip_took[i]) skip_phase[i] = 0;
          break;
        end
        stale = gate_k[i] - ep.number < -1;
        p = pattern_of(seen_at(n), i);
      end else begin
        ep = epochs[lock_epoch[i]];
        p = lock_pattern[i];
        stale = gate_stale[i];
      end
      t = gate_time(ep, gate_k[i], gate_j[i], p);
      e = emission(t);
      distance = count_distance(e, c + GATE_LOOK);
      if (!stale && distance > 0) begin
        if (skip_took[i]) skip_phase[i] = 0;
        break;
      end
      if (first_now) begin
        boundaries++;
        if (boundaries == 2) multi_boundary++;
        if (seen_moved[i]) begin
          seen_moved[i] = 0;
          commits++;
          skip_phase[i] = 1;
          skip_took[i] = 0;
          if (took) switch_after_take++;
        end
        if (seen_changed(n, i)) boundary_same_cycle++;
        else if (seen_changed(n - 1, i)) boundary_cycle_before++;
        if (seen_changes[i] >= 2) replaced++;
        seen_changes[i] = 0;
        last_first_cycle[i] = n;
        committed_set[i] = p;
        gate_locked[i] = 1;
        gate_stale[i] = stale;
        lock_epoch[i] = use_index;
        lock_pattern[i] = p;
      end
      handled++;
      refused = 0;
      if (!p.mask) begin
        // stepped through
      end else if (stale || distance < 0) begin
        refused = 1;
      end else if (prev_valid[i] && time_distance(t, prev_time[i]) < p.gap) begin
        refused = 1;
      end else begin
        pending_t g;
        g.taken_cycle = n;
        if (debug && i == 0) $display("model take n %0d k %0d j %0d t %0d code %0d", n, gate_k[i], gate_j[i], t, t & 12'hFFF);
        g.code = int'(t & 12'hFFF);
        g.width = p.width;
        pending[i].push_back(g);
        prev_valid[i] = 1;
        prev_time[i] = t;
        skip_took[i] = 1;
        took = 1;
        if (check_bound && !within_bound(n, i, p)) begin
          bound_misses++;
          if (bound_misses <= 10) $display("ERROR cycle %0d input %0d takes a gate of a set seen more than 39 cycles ago", n, i);
        end
      end
      if (refused && skip_phase[i]) begin
        skipped++;
        if (debug && i == 0) $display("model skip n %0d k %0d j %0d", n, gate_k[i], gate_j[i]);
      end else if (refused) begin
        late++;
        if (debug) $display("model late n %0d input %0d k %0d j %0d e-dist %0d stale %0d first %0d pitch %0d offset %0d delay %0d mask %0d prevdist %0d", n, i, gate_k[i], gate_j[i], distance, stale, first_now, p.pitch, p.offset, p.delay, p.mask, time_distance(t, prev_time[i]));
      end
      gate_j[i]++;
      if (gate_j[i] == (256 >> lock_pattern[i].pitch)) begin
        gate_j[i] = 0;
        gate_k[i]++;
        gate_locked[i] = 0;
      end
    end
  endtask

  // Port of cycle n; hold-off against the hits seen so far
  task automatic model_port(int i, longint n, output bit [1:0] valid, output int code[2],
                            output int held);
    longint start_count;
    bit hold;
    valid = '0;
    code[0] = 0;
    code[1] = 0;
    held = 0;
    start_count = n > 0 ? (count_history[n-1] + 1 + GATE_LEAD) & MASK48 : 0;
    hold = 0;
    foreach (windows[i][w]) begin
      if (windows[i][w].open && windows[i][w].arrive <= n) begin
        if (count_distance(start_count, windows[i][w].window_end) < 0) hold = 1;
        else windows[i][w].open = 0;
      end
    end
    while (windows[i].size() > 0 && !windows[i][0].open && windows[i][0].arrive <= n) begin
      void'(windows[i].pop_front());
    end
    while (pending[i].size() > 0 && pending[i][0].taken_cycle + GATE_LOOK <= n) begin
      pending_t g;
      g = pending[i].pop_front();
      if (g.taken_cycle + GATE_LOOK == n) begin
        if (hold) begin
          held++;
        end else begin
          code[valid[0]] = g.code;
          valid[valid[0]] = 1'b1;
          expected_width[i] = g.width;
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------
  // Per-cycle model step and check, at the falling edge
  // ---------------------------------------------------------------------

  bit publish_now;
  bit restart_now;
  bit take_now;
  bit take_before;
  bit in_reset;

  task automatic model_reset();
    set_history.delete();
    count_history.delete();
    epochs.delete();
    epochs_published = 0;
    cycle_number = 0;
    model_enable_q = 0;
    model_running = 0;
    model_starting = 0;
    model_blocked = 0;
    use_index = -1;
    for (int i = 0; i < INPUTS; i++) begin
      pending[i].delete();
      windows[i].delete();
      expected_width[i] = 0;
      prev_valid[i] = 0;
      gate_locked[i] = 0;
      skip_phase[i] = 0;
      seen_changes[i] = 0;
      last_first_cycle[i] = -10;
      for (int kind = 0; kind < KINDS; kind++) begin
        live_count[i][kind] = 0;
        snap_count[i][kind] = 0;
        snap_pending[i][kind] = 0;
      end
    end
    snap_due = -1;
    late_pulse_expected = 0;
    late_pulse_next = 0;
  endtask

  function automatic longint saturate(longint value);
    longint top;
    top = (64'd1 << COUNT_W) - 1;
    return value > top ? top : value;
  endfunction

  task automatic check(string what, longint got, longint want, int i);
    if (got !== want) begin
      errors++;
      if (errors <= 30) begin
        $display("ERROR cycle %0d count %0d input %0d %s: got %0d, want %0d", cycle_number,
                 count, i, what, got, want);
      end
    end
  endtask

  task automatic model_cycle();
    longint n;
    bit jump;
    bit stop;
    int late_total;
    bit starts_now;
    bit reach_event;
    settings_t s;
    n = cycle_number;
    s = set_now;
    if (debug && n > 0 && (s.pitch != set_history[n-1].pitch || s.offset != set_history[n-1].offset || s.mask != set_history[n-1].mask || s.min_gap != set_history[n-1].min_gap || s.delay[0] != set_history[n-1].delay[0]))
      $display("settings change n %0d pitch %0d offset %0d mask %h gap %0d delay0 %0d", n, s.pitch, s.offset, s.mask, s.min_gap, s.delay[0]);
    set_history.push_back(s);
    count_history.push_back(longint'(count));
    jump = n > 0 && count_history[n] != ((count_history[n-1] + 1) & MASK48);

    live_before = live_count;
    // Reach of the epoch in use, on the count the unit expects two cycles ahead
    reach_event = 0;
    starts_now = model_starting && n == start_cycle;
    if (starts_now) begin
      model_starting = 0;
      if (in_reach(epochs[epoch_in_use(n)], count_history[n-1] + 1)) begin
        model_running = 1;
      end else begin
        starts_now = 0;
        reach_event = 1;
        reaches_lost++;
      end
    end else if (model_running && n > 1
        && !in_reach(epochs[epoch_in_use(n)], count_history[n-2] + 2)) begin
      reach_event = 1;
      reaches_lost++;
    end

    // Port of this cycle
    for (int i = 0; i < INPUTS; i++) begin
      bit [1:0] valid;
      int code[2];
      int held;
      model_port(i, n, valid, code, held);
      if (n > 1 && !set_history[n-2].enable) expected_width[i] = 0;
      check("gate_valid", gate_valid[i], valid, i);
      check("gate_code0", gate_code[i][0], valid[0] ? code[0] : 0, i);
      check("gate_code1", gate_code[i][1], valid[1] ? code[1] : 0, i);
      check("gate_width", gate_width[i], expected_width[i], i);
      gates_seen += valid[0] + valid[1];
      gates_held += held;
      if (valid[1]) two_per_cycle++;
      live_count[i][0] += valid[0] + valid[1];
      live_count[i][1] += held;
    end

    // Status of this cycle
    check("running", ctl.running, model_running, 0);
    check("waiting", ctl.waiting, model_enable_q && !model_running, 0);
    check("late_pulse", ctl.late_pulse, late_pulse_expected, 0);

    // Epoch publish
    if (publish_now && !restart_now) begin
      epoch_t ep;
      ep.fixed_time = {epoch.bundle.epoch, epoch.bundle.epoch_frac};
      ep.period = epoch.bundle.period;
      ep.recip = epoch.bundle.recip;
      ep.number = epochs_published++;
      ep.cycle = n;
      epochs.push_back(ep);
      if (model_enable_q && !model_blocked && !jump && !model_running && !model_starting
          && !(reach_event && !model_running)) begin
        model_starting = 1;
        start_cycle = n + GATE_EPOCH_DELAY;
      end
    end

    // Stop or start, then the gates of this cycle
    stop = !model_enable_q || restart_now || jump || (reach_event && model_running);
    use_index = epoch_in_use(n);
    late_total = 0;
    if (stop) begin
      model_running = 0;
      model_starting = 0;
      for (int i = 0; i < INPUTS; i++) begin
        while (pending[i].size() > 0 && pending[i][$].taken_cycle + GATE_LOOK > n) begin
          void'(pending[i].pop_back());
        end
      end
    end else begin
      if (starts_now) begin
        model_start(n);
      end
      if (model_running) begin
        for (int i = 0; i < INPUTS; i++) begin
          int late;
          int skipped;
          if (seen_changed(n, i) && !starts_now) begin
            seen_changes[i]++;
            seen_moved[i] = 1;
            if (last_first_cycle[i] == n - 1) boundary_cycle_after++;
          end
          model_handle(i, n, late, skipped);
          live_count[i][2] += late;
          live_count[i][3] += skipped;
          late_total += late;
          gates_late += late;
          gates_skipped += skipped;
        end
      end
    end
    model_blocked = jump || (model_blocked && !restart_now);
    late_pulse_expected = late_pulse_next;
    late_pulse_next = late_total > 0 || reach_event;

    // Hits seen in h + 6
    for (int i = 0; i < INPUTS; i++) begin
      if (hit_now[i]) begin
        window_t w;
        w.arrive = n + 2;
        w.window_end = 0;
        w.open = 1;
        windows[i].push_back(w);
      end
      foreach (windows[i][w]) begin
        if (windows[i][w].arrive == n + 1) begin
          windows[i][w].window_end = (longint'(hit_delayed[i]) + s.holdoff) & MASK48;
        end
      end
    end

    count_step(n);
    model_enable_q = s.enable;
    cycle_number++;
  endtask

  // Live counts hold this cycle's events already; the take moves them
  longint interval_start[INPUTS][KINDS];
  longint live_before[INPUTS][KINDS];

  typedef struct {
    longint visible;
    longint value[INPUTS][KINDS];
  } copy_t;
  copy_t copies[$];

  task automatic count_step(longint n);
    if (take_now) begin
      copy_t copy;
      for (int i = 0; i < INPUTS; i++) begin
        for (int kind = 0; kind < KINDS; kind++) begin
          copy.value[i][kind] = saturate(live_before[i][kind] - interval_start[i][kind]);
          interval_start[i][kind] = live_before[i][kind];
        end
      end
      copy.visible = n + 2;
      copies.push_back(copy);
    end
    while (copies.size() > 0 && n >= copies[0].visible) begin
      copy_t copy;
      copy = copies.pop_front();
      for (int i = 0; i < INPUTS; i++) begin
        for (int kind = 0; kind < KINDS; kind++) snap_count[i][kind] = copy.value[i][kind];
      end
    end
  endtask

  // Hit coarse as the unit holds it one cycle after raw
  coarse_t hit_delayed[INPUTS];
  always @(posedge clk) begin
    for (int i = 0; i < INPUTS; i++) hit_delayed[i] <= hit_coarse_now[i];
  end

  always @(negedge clk) begin
    if (!in_reset) begin
      model_cycle();
      for (int i = 0; i < INPUTS; i++) begin
        check("gates", ctl.gates[i], snap_count_at(i, 0), i);
        check("held", ctl.held[i], snap_count_at(i, 1), i);
        check("late", ctl.late[i], snap_count_at(i, 2), i);
        check("skipped", ctl.skipped[i], snap_count_at(i, 3), i);
      end
    end
  end

  function automatic longint snap_count_at(int i, int kind);
    return snap_count[i][kind];
  endfunction

  // ---------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------

  // Epoch source: period in 10.22, publish lag in cycles relative to the epoch
  logic [81:0] next_epoch;
  logic [31:0] source_period;
  int publish_lag;
  longint epoch_skew;
  int jitter;
  bit source_on;
  bit restart_request;
  longint load_request;
  bit load_pending;
  int hit_percent;
  bit take_request;

  function automatic logic [31:0] reciprocal(logic [31:0] period);
    logic [127:0] r;
    r = (128'd1 << 63) / period;
    return r > 32'hFFFF_FFFF ? 32'hFFFF_FFFF : 32'(r);
  endfunction

  function automatic logic [31:0] period_ppm(real ppm);
    real p;
    p = real'(PERIOD_NOMINAL) / (1.0 + ppm * 1.0e-6);
    return 32'(longint'(p));
  endfunction

  // Drive the inputs of the next cycle, just after the edge
  always @(posedge clk) begin
    #0.1;
    publish_now = 0;
    restart_now = 0;
    take_now = take_request;
    take_request = 0;
    if (!rst_n) begin
      count <= '0;
    end else if (load_pending) begin
      count <= coarse_t'(load_request);
      load_pending = 0;
    end else begin
      count <= count + 1'b1;
    end
    #0.1;
    if (restart_request) begin
      restart_now = 1;
      restart_request = 0;
    end else if (source_on && rst_n) begin
      longint due;
      due = longint'(next_epoch >> 34) + publish_lag;
      if (count_distance(longint'(count), due) >= 0) begin
        publish_now = 1;
        epoch.bundle.epoch = 60'((next_epoch >> 22) + 82'(epoch_skew << 12));
        epoch.bundle.epoch_frac = next_epoch[21:0];
        epoch.bundle.period = source_period;
        epoch.bundle.recip = reciprocal(source_period);
        next_epoch = (next_epoch + (82'(source_period) << 8) + 82'($signed(jitter_draw()))) & MASK82;
      end
    end
    epoch.publish = publish_now;
    epoch.restart = restart_now;
    snapshot.take = take_before;
    take_before = take_now;
    for (int i = 0; i < INPUTS; i++) begin
      hit_now[i] = rst_n && $urandom_range(0, 999) < hit_percent;
      hit_coarse_now[i] = count - coarse_t'(4);
    end
  end

  function automatic int jitter_draw();
    if (jitter == 0) return 0;
    return $urandom_range(0, 2 * jitter) - jitter;
  endfunction

  // Returns just after the inputs of the new cycle are driven
  task automatic wait_cycles(int cycles);
    repeat (cycles) @(posedge clk);
    #0.3;
  endtask

  // First epoch a little ahead of the count
  task automatic source_begin(real ppm, int lag, int jit);
    @(posedge clk);
    #0.05;
    source_period = period_ppm(ppm);
    publish_lag = lag;
    jitter = jit;
    next_epoch = (82'(longint'(count) + 60) << 34) + 82'($urandom_range(0, 4095) << 22)
        + 82'($urandom_range(0, (1 << 22) - 1));
    source_on = 1;
  endtask

  task automatic epoch_restart(real ppm, int lag);
    @(posedge clk);
    #0.05;
    restart_request = 1;
    source_on = 0;
    wait_cycles(3 + $urandom_range(0, 40));
    source_begin(ppm, lag, jitter);
  endtask

  task automatic time_load(longint value);
    @(posedge clk);
    #0.05;
    load_request = value;
    load_pending = 1;
    source_on = 0;
  endtask

  task automatic default_settings();
    set_now.enable = 0;
    set_now.pitch = 4;
    set_now.offset = 0;
    set_now.mask = 8'hFF;
    set_now.holdoff = 0;
    set_now.min_gap = 0;
    for (int i = 0; i < INPUTS; i++) begin
      set_now.delay[i] = 0;
      set_now.width[i] = 100 + i;
    end
  endtask

  task automatic random_delays(int span);
    for (int i = 0; i < INPUTS; i++) begin
      set_now.delay[i] = $urandom_range(0, 2 * span) - span;
      set_now.width[i] = $urandom_range(0, 65535);
    end
  endtask

  task automatic snapshot_now();
    @(posedge clk);
    #0.05;
    take_request = 1;
  endtask

  task automatic do_reset(int cycles);
    in_reset = 1;
    rst_n = 0;
    wait_cycles(cycles);
    @(negedge clk);
    model_reset();
    for (int i = 0; i < INPUTS; i++) begin
      for (int kind = 0; kind < KINDS; kind++) begin
        interval_start[i][kind] = 0;
      end
    end
    copies.delete();
    @(posedge clk);
    #0.05;
    rst_n = 1;
    @(negedge clk);
    in_reset = 0;
  endtask

  // Run a while with a snapshot now and then
  task automatic run_with_snapshots(int cycles);
    for (int k = 0; k < cycles / 500; k++) begin
      wait_cycles(480 + $urandom_range(0, 40));
      snapshot_now();
    end
  endtask

  // Tests
  task automatic test_steady(real ppm, int pitch, int lag);
    default_settings();
    set_now.pitch = pitch;
    set_now.offset = $urandom_range(0, 255);
    random_delays(20000);
    set_now.enable = 1;
    source_begin(ppm, lag, 0);
    run_with_snapshots(4000);
  endtask

  task automatic test_pitches();
    default_settings();
    set_now.enable = 1;
    source_begin(0.0, -7, 0);
    for (int pitch = 0; pitch <= 9; pitch++) begin
      set_now.pitch = pitch;
      set_now.offset = $urandom_range(0, 255);
      run_with_snapshots(1500);
    end
  endtask

  task automatic test_delay_limits();
    default_settings();
    set_now.pitch = 2;
    for (int i = 0; i < INPUTS; i++) begin
      set_now.delay[i] = i % 2 ? 131071 : -131072;
    end
    set_now.offset = 255;
    set_now.enable = 1;
    source_begin(25.0, -7, 0);
    run_with_snapshots(2000);
    set_now.offset = 0;
    for (int i = 0; i < INPUTS; i++) begin
      set_now.delay[i] = i % 2 ? -131072 : 131071;
    end
    run_with_snapshots(2000);
    source_begin(-25.0, 5, 0);
    run_with_snapshots(2000);
  endtask

  task automatic test_two_per_cycle();
    default_settings();
    set_now.pitch = 2;
    set_now.enable = 1;
    random_delays(3000);
    source_begin(25.0, 5, 40);
    run_with_snapshots(4000);
  endtask

  task automatic test_commits();
    default_settings();
    set_now.enable = 1;
    source_begin(0.0, 5, 20);
    for (int k = 0; k < 40; k++) begin
      wait_cycles($urandom_range(20, 200));
      case ($urandom_range(0, 5))
        0: set_now.pitch = $urandom_range(0, 10);
        1: set_now.offset = $urandom_range(0, 255);
        2: set_now.mask = 8'($urandom);
        3: set_now.min_gap = $urandom_range(0, 1) ? $urandom_range(0, 4000) : $urandom_range(0, 65535);
        4: set_now.delay[$urandom_range(0, INPUTS - 1)] = $urandom_range(0, 262143) - 131072;
        default: set_now.width[$urandom_range(0, INPUTS - 1)] = $urandom_range(0, 65535);
      endcase
      if ($urandom_range(0, 9) == 0) snapshot_now();
    end
    snapshot_now();
    wait_cycles(100);
  endtask

  task automatic test_holdoff();
    default_settings();
    set_now.pitch = 3;
    set_now.enable = 1;
    hit_percent = 30;
    source_begin(-25.0, -7, 0);
    for (int k = 0; k < 30; k++) begin
      set_now.holdoff = $urandom_range(0, 2) == 0 ? $urandom_range(0, 20) : $urandom_range(0, 300);
      run_with_snapshots(500);
    end
    hit_percent = 0;
  endtask

  task automatic test_restart();
    default_settings();
    set_now.pitch = 4;
    set_now.enable = 1;
    random_delays(5000);
    source_begin(0.0, 5, 10);
    for (int k = 0; k < 8; k++) begin
      run_with_snapshots(1000);
      epoch_restart($urandom_range(0, 1) ? 25.0 : -25.0, $urandom_range(0, 1) ? 5 : -7);
    end
    run_with_snapshots(1000);
    // Enable toggles at any time
    for (int k = 0; k < 10; k++) begin
      wait_cycles($urandom_range(1, 300));
      set_now.enable = !set_now.enable;
    end
    set_now.enable = 1;
    run_with_snapshots(1000);
  endtask

  task automatic test_jump();
    default_settings();
    set_now.pitch = 3;
    set_now.enable = 1;
    hit_percent = 5;
    set_now.holdoff = 100;
    source_begin(0.0, 5, 0);
    run_with_snapshots(1000);
    time_load(longint'(count) - 5000);
    wait_cycles(200);
    epoch_restart(0.0, 5);
    run_with_snapshots(1000);
    time_load(longint'(count) + 123456789);
    wait_cycles(100);
    source_begin(0.0, 5, 0);
    wait_cycles(500);
    epoch_restart(25.0, -7);
    run_with_snapshots(1000);
    hit_percent = 0;
  endtask

  task automatic test_saturation();
    default_settings();
    set_now.pitch = 2;
    set_now.min_gap = 3000;
    set_now.enable = 1;
    hit_percent = 20;
    set_now.holdoff = 40;
    source_begin(25.0, 5, 0);
    wait_cycles(3000);
    snapshot_now();
    wait_cycles(3000);
    snapshot_now();
    wait_cycles(10);
    hit_percent = 0;
  endtask

  task automatic test_random();
    default_settings();
    set_now.enable = 1;
    set_now.pitch = $urandom_range(0, 10);
    random_delays(131071);
    hit_percent = $urandom_range(0, 20);
    set_now.holdoff = $urandom_range(0, 60);
    source_begin(real'($urandom_range(0, 50)) - 25.0, $urandom_range(0, 1) ? 5 : -7, 30);
    for (int k = 0; k < 20; k++) begin
      wait_cycles($urandom_range(50, 400));
      case ($urandom_range(0, 7))
        0: set_now.pitch = $urandom_range(0, 10);
        1: set_now.offset = $urandom_range(0, 255);
        2: set_now.mask = 8'($urandom);
        3: set_now.min_gap = $urandom_range(0, 6000);
        4: set_now.delay[$urandom_range(0, INPUTS - 1)] = $urandom_range(0, 262143) - 131072;
        5: snapshot_now();
        6: set_now.holdoff = $urandom_range(0, 100);
        default: epoch_restart(real'($urandom_range(0, 50)) - 25.0, 5);
      endcase
    end
    snapshot_now();
    wait_cycles(50);
    hit_percent = 0;
  endtask

  // Changes of every shadowed setting at random cycles on a steady grid, the
  // gap at its floor: no change may count LATE
  task automatic test_commit_legal(real ppm, int lag);
    default_settings();
    set_now.pitch = 2;
    set_now.enable = 1;
    random_delays(131071);
    source_begin(ppm, lag, 0);
    for (int k = 0; k < 150; k++) begin
      wait_cycles($urandom_range(1, 60));
      case ($urandom_range(0, 5))
        0: set_now.pitch = $urandom_range(0, 10);
        1: set_now.offset = $urandom_range(0, 255);
        2: set_now.mask = 8'($urandom);
        3: set_now.min_gap = $urandom_range(0, 2048);
        4: set_now.delay[$urandom_range(0, INPUTS - 1)] = $urandom_range(0, 262143) - 131072;
        default: begin
          set_now.pitch = $urandom_range(2, 8);
          set_now.offset = $urandom_range(0, 255);
          random_delays(131071);
        end
      endcase
      if ($urandom_range(0, 9) == 0) snapshot_now();
    end
    snapshot_now();
    wait_cycles(100);
    if (gates_late != 0) begin
      errors++;
      $display("ERROR %0d gates dropped as LATE by settings changes", gates_late);
    end
  endtask

  // Skipped gates of all inputs so far, from the model
  function automatic longint skipped_of(int i);
    return live_count[i][3];
  endfunction

  task automatic expect_skips(string what, ref longint baseline[INPUTS], input int want);
    for (int i = 0; i < INPUTS; i++) begin
      if (skipped_of(i) - baseline[i] != want) begin
        errors++;
        $display("ERROR %s: input %0d skipped %0d gates, the specification says %0d", what, i,
                 skipped_of(i) - baseline[i], want);
      end
      baseline[i] = skipped_of(i);
    end
  endtask

  task automatic expect_no_late(string what);
    if (gates_late != 0) begin
      errors++;
      $display("ERROR %s: %0d gates dropped as LATE by settings changes", what, gates_late);
    end
  endtask

  // A pattern moved earlier than the gap, which the old rule never took while
  // the input was unmasked: taken within a pilot period, skipping slot 0 (629 u
  // less 1,000 u after slot 255), then the same through a masked period, which
  // skips nothing
  task automatic test_commit_blocked();
    longint commits_before;
    longint baseline[INPUTS];
    default_settings();
    set_now.pitch = 2;
    set_now.offset = 3;
    set_now.enable = 1;
    source_begin(10.0, 5, 0);
    wait_cycles(300);
    for (int i = 0; i < INPUTS; i++) baseline[i] = skipped_of(i);
    commits_before = commits;
    set_now.offset = 0;
    for (int i = 0; i < INPUTS; i++) set_now.delay[i] = -1000;
    wait_cycles(8 + 51);
    if (commits != commits_before + INPUTS) begin
      errors++;
      $display("ERROR %0d inputs took the earlier pattern within the bound, not %0d",
               commits - commits_before, INPUTS);
    end
    wait_cycles(200);
    expect_skips("OFFSET 3 to 0 with the delay cut by 1,000 u", baseline, 1);
    set_now.offset = 3;
    for (int i = 0; i < INPUTS; i++) set_now.delay[i] = 0;
    wait_cycles(100);
    set_now.mask = 8'h00;
    wait_cycles(100);
    set_now.offset = 0;
    for (int i = 0; i < INPUTS; i++) set_now.delay[i] = -1000;
    wait_cycles(100);
    set_now.mask = 8'hFF;
    wait_cycles(300);
    expect_skips("the same change through a masked period", baseline, 0);
    if (commits < commits_before + 5 * INPUTS) begin
      errors++;
      $display("ERROR the masked period did not let the new pattern in");
    end
    snapshot_now();
    wait_cycles(50);
    expect_no_late("commit_blocked");
  endtask

  // A pattern of one gate a period at the end of it, changed to a dense one:
  // the new set reaches the period the input waits on, and where the write
  // comes after the last gate, the next boundary in the same cycle
  task automatic test_commit_second();
    default_settings();
    set_now.enable = 1;
    for (int round = 0; round < 6; round++) begin
      set_now.pitch = 8;
      set_now.offset = 252 + round % 4;
      random_delays(1500);
      source_begin(real'($urandom_range(0, 50)) - 25.0, 5, 0);
      wait_cycles(150);
      set_now.pitch = 2 + round % 2;
      set_now.offset = 0;
      wait_cycles(250);
      snapshot_now();
    end
    // Delay cuts of more than a pilot period at N = 128 and 256, which skip
    // across two boundaries in one cycle
    for (int round = 0; round < 4; round++) begin
      set_now.pitch = 7 + round % 2;
      set_now.offset = $urandom_range(0, 255);
      for (int i = 0; i < INPUTS; i++) set_now.delay[i] = 131071;
      wait_cycles(150);
      for (int i = 0; i < INPUTS; i++) set_now.delay[i] = -131072;
      wait_cycles(150);
      snapshot_now();
    end
    wait_cycles(50);
    expect_no_late("commit_second");
    if (multi_boundary == 0) begin
      errors++;
      $display("ERROR no input handled two boundaries in one cycle");
    end
  endtask

  // The specification's first example: OFFSET 3 to 0 at N = 4 skips slot 0
  task automatic test_example_offset();
    longint baseline[INPUTS];
    default_settings();
    set_now.pitch = 2;
    set_now.offset = 3;
    set_now.enable = 1;
    source_begin(0.0, 5, 0);
    wait_cycles(200);
    for (int i = 0; i < INPUTS; i++) baseline[i] = skipped_of(i);
    for (int round = 0; round < 6; round++) begin
      set_now.offset = 0;
      wait_cycles(97 + 13 * round);
      expect_skips("OFFSET 3 to 0", baseline, 1);
      set_now.offset = 3;
      wait_cycles(101 + 7 * round);
      expect_skips("OFFSET 0 to 3", baseline, 0);
    end
    snapshot_now();
    wait_cycles(50);
    expect_no_late("example_offset");
  endtask

  // The second example: a delay cut by 1,000 u skips one gate, by 468 u none
  // and by 3,000 u two
  task automatic test_example_delay();
    longint baseline[INPUTS];
    int cuts[3] = '{1000, 468, 3000};
    int skips[3] = '{1, 0, 2};
    default_settings();
    set_now.pitch = 2;
    set_now.enable = 1;
    source_begin(0.0, -7, 0);
    wait_cycles(200);
    for (int i = 0; i < INPUTS; i++) baseline[i] = skipped_of(i);
    for (int round = 0; round < 9; round++) begin
      for (int i = 0; i < INPUTS; i++) set_now.delay[i] = -cuts[round % 3];
      wait_cycles(90 + 11 * round);
      expect_skips($sformatf("GATE_DELAY cut by %0d u", cuts[round % 3]), baseline, skips[round % 3]);
      for (int i = 0; i < INPUTS; i++) set_now.delay[i] = 0;
      wait_cycles(95 + 5 * round);
      expect_skips("GATE_DELAY raised back to 0", baseline, 0);
    end
    snapshot_now();
    wait_cycles(50);
    expect_no_late("example_delay");
  endtask

  // The third example exactly: slot 0 of period 3 at the start of a cycle c_a,
  // so due in c_a - 8 with code 0, and PITCH_LOG2 2 seen from c_a + 2 while
  // the inputs wait on slot 128. Slots 0 to 192 are skipped, and slots 196 and
  // 200 are on the port in c_a + 22 with codes 432 and 2949.
  task automatic test_example_pitch();
    longint aligned;
    longint baseline[INPUTS];
    default_settings();
    set_now.pitch = 8;
    set_now.offset = 128;
    set_now.enable = 1;
    @(posedge clk);
    #0.05;
    aligned = longint'(count) + 200;
    source_period = PERIOD_NOMINAL;
    publish_lag = 5;
    jitter = 0;
    next_epoch = (82'(aligned) << 34) - 3 * (82'(source_period) << 8);
    source_on = 1;
    // Written in the cycle with count c_a - 4, so seen from c_a + 2
    do @(negedge clk); while (longint'(count) != aligned - 5);
    for (int i = 0; i < INPUTS; i++) baseline[i] = skipped_of(i);
    wait_cycles(1);
    set_now.pitch = 2;
    do @(negedge clk); while (longint'(count) != aligned + 22);
    for (int i = 0; i < INPUTS; i++) begin
      if (gate_valid[i] != 2'b11 || gate_code[i][0] != 432 || gate_code[i][1] != 2949) begin
        errors++;
        $display("ERROR input %0d in cycle c_a + 22: gates %b codes %0d %0d, want 11, 432, 2949",
                 i, gate_valid[i], gate_code[i][0], gate_code[i][1]);
      end
    end
    expect_skips("PITCH_LOG2 8 to 2 at OFFSET 128", baseline, 49);
    wait_cycles(300);
    expect_skips("after the pitch change", baseline, 0);
    // The same change at other points of the period
    for (int round = 0; round < 12; round++) begin
      set_now.pitch = 8;
      wait_cycles(60 + 3 * round);
      set_now.pitch = 2;
      wait_cycles(70 + 5 * round);
    end
    snapshot_now();
    wait_cycles(50);
    expect_no_late("example_pitch");
  endtask

  // Writes swept across the boundaries one cycle at a time, some of them in
  // pairs a few cycles apart, with the bound of the specification checked on
  // every gate taken
  task automatic test_commit_boundary();
    default_settings();
    set_now.pitch = 2;
    set_now.enable = 1;
    random_delays(131071);
    check_bound = 1;
    source_begin(0.0, 5, 0);
    wait_cycles(200);
    for (int k = 0; k < 80; k++) begin
      wait_cycles(41);
      case (k % 4)
        0: set_now.offset = (set_now.offset + 1) % 4;
        1: set_now.delay[k % INPUTS] = set_now.delay[k % INPUTS] - 700;
        2: begin
          set_now.offset = (set_now.offset + 2) % 4;
          wait_cycles(1 + k % 5);
          set_now.offset = (set_now.offset + 1) % 4;
        end
        default: begin
          set_now.width[k % INPUTS] = set_now.width[k % INPUTS] + 1;
          wait_cycles(2 + k % 7);
          for (int i = 0; i < INPUTS; i++) set_now.delay[i] = set_now.delay[i] + 300;
        end
      endcase
      if (k % 10 == 0) snapshot_now();
    end
    snapshot_now();
    wait_cycles(100);
    expect_no_late("commit_boundary");
    if (boundary_same_cycle == 0 || boundary_cycle_before == 0 || boundary_cycle_after == 0
        || replaced == 0) begin
      errors++;
      $display("ERROR boundaries not reached: same cycle %0d, cycle before %0d, cycle after %0d, replaced %0d",
               boundary_same_cycle, boundary_cycle_before, boundary_cycle_after, replaced);
    end
    if (bound_misses != 0) begin
      errors++;
    end
  endtask

  // Delay cuts of a pilot period and more, which skip into the next period;
  // at 8 bits SKIPPED saturates and never wraps
  task automatic test_skipped_saturation();
    default_settings();
    set_now.pitch = 2;
    set_now.enable = 1;
    source_begin(0.0, 5, 0);
    wait_cycles(200);
    snapshot_now();
    for (int round = 0; round < 8; round++) begin
      for (int i = 0; i < INPUTS; i++) set_now.delay[i] = round % 2 ? -131072 : 131071;
      wait_cycles(150);
    end
    snapshot_now();
    wait_cycles(20);
    expect_no_late("skipped_saturation");
  endtask

  // Epochs published out of reach, then the last epoch leaving reach
  task automatic test_reach();
    default_settings();
    set_now.pitch = 3;
    set_now.enable = 1;
    random_delays(20000);
    hit_percent = 5;
    set_now.holdoff = 30;
    epoch_skew = 1500;
    source_begin(0.0, 5, 0);
    run_with_snapshots(500);
    epoch_skew = 0;
    run_with_snapshots(1000);
    epoch_skew = -1100;
    run_with_snapshots(500);
    epoch_skew = 0;
    run_with_snapshots(1000);
    epoch_skew = 1000;
    run_with_snapshots(500);
    epoch_skew = -980;
    run_with_snapshots(500);
    epoch_skew = 0;
    run_with_snapshots(1000);
    source_on = 0;
    run_with_snapshots(1500);
    source_begin(25.0, -7, 0);
    run_with_snapshots(1000);
    hit_percent = 0;
    snapshot_now();
    wait_cycles(20);
    if (reaches_lost < 3) begin
      errors++;
      $display("ERROR only %0d stops for reach", reaches_lost);
    end
  endtask

  task automatic test_reset_mid();
    test_two_per_cycle();
    wait_cycles($urandom_range(0, 50));
    source_on = 0;
    do_reset(3);
    test_steady(0.0, 3, 5);
  endtask

  string test_name;
  string figure;
  bit debug;

  initial begin
    errors = 0;
    in_reset = 1;
    source_on = 0;
    restart_request = 0;
    load_pending = 0;
    hit_percent = 0;
    take_request = 0;
    jitter = 0;
    epoch_skew = 0;
    reaches_lost = 0;
    commits = 0;
    switch_after_take = 0;
    multi_boundary = 0;
    boundary_same_cycle = 0;
    boundary_cycle_before = 0;
    boundary_cycle_after = 0;
    replaced = 0;
    bound_misses = 0;
    check_bound = 0;
    gates_skipped = 0;
    publish_now = 0;
    restart_now = 0;
    take_now = 0;
    take_before = 0;
    epoch.publish = 0;
    epoch.restart = 0;
    epoch.bundle = '0;
    snapshot.take = 0;
    hit_now = '0;
    for (int i = 0; i < INPUTS; i++) hit_coarse_now[i] = '0;
    default_settings();
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    debug = $test$plusargs("debug");
    do_reset(4);
    case (test_name)
      "nominal": test_steady(0.0, 4, -7);
      "ppm_plus": test_steady(25.0, 3, 5);
      "ppm_minus": test_steady(-25.0, 5, -7);
      "pitches": test_pitches();
      "delay_limits": test_delay_limits();
      "two_per_cycle": test_two_per_cycle();
      "commits": test_commits();
      "holdoff": test_holdoff();
      "restart": test_restart();
      "jump": test_jump();
      "saturation": test_saturation();
      "random": test_random();
      "reset_mid": test_reset_mid();
      "reach": test_reach();
      "commit_legal": test_commit_legal(0.0, 5);
      "commit_legal_fast": test_commit_legal(25.0, -7);
      "commit_legal_slow": test_commit_legal(-25.0, 5);
      "commit_blocked": test_commit_blocked();
      "commit_second": test_commit_second();
      "commit_boundary": test_commit_boundary();
      "example_offset": test_example_offset();
      "example_delay": test_example_delay();
      "example_pitch": test_example_pitch();
      "skipped_saturation": test_skipped_saturation();
      default: begin
        test_steady(0.0, 4, -7);
        test_commits();
        test_holdoff();
        test_restart();
      end
    endcase
    wait_cycles(20);
    figure = $sformatf("FIGURE gates %0d held %0d late %0d skipped %0d two_per_cycle %0d",
                       gates_seen, gates_held, gates_late, gates_skipped, two_per_cycle);
    figure = {figure, $sformatf(" reach_stops %0d switches %0d after_take %0d two_boundaries %0d",
                                reaches_lost, commits, switch_after_take, multi_boundary)};
    figure = {figure, $sformatf(" boundary_same %0d before %0d after %0d replaced %0d",
                                boundary_same_cycle, boundary_cycle_before, boundary_cycle_after,
                                replaced)};
    $display("%s", figure);
    if (test_name == "skipped_saturation") begin
      for (int i = 0; i < INPUTS; i++) begin
        if (ctl.skipped[i] != (1 << COUNT_W) - 1) begin
          errors++;
          $display("ERROR input %0d did not saturate: skipped %0d", i, ctl.skipped[i]);
        end
      end
    end
    if (test_name == "saturation") begin
      for (int i = 0; i < INPUTS; i++) begin
        if (ctl.gates[i] != (1 << COUNT_W) - 1 || ctl.held[i] != (1 << COUNT_W) - 1
            || ctl.late[i] != (1 << COUNT_W) - 1) begin
          errors++;
          $display("ERROR input %0d did not saturate: gates %0d held %0d late %0d", i,
                   ctl.gates[i], ctl.held[i], ctl.late[i]);
        end
      end
    end
    if (gates_seen == 0) begin
      errors++;
      $display("ERROR no gate was emitted");
    end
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
