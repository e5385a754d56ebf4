// Time base, ten front ends and the calibration, wired as at the top
module tb_abq_tdc;
  import abq_pkg::*;
  import tdc_tb_pkg::*;

  // Latencies of the specification, in cycles after the port cycle
  localparam int TAKE_DELAY = 2;
  localparam int FE_LATENCY = 4;
  localparam int TOTAL_LATENCY = 9;
  localparam int LOOKUP_LATENCY = TOTAL_LATENCY - FE_LATENCY;

  localparam int FILL_CYCLES = TABLE_DEPTH;
  localparam int FILL_CYCLES_MAX = 200;
  localparam int WINDOW_CYCLES_MAX = 4;
  localparam int WINDOW_TIMEOUT = 400;
  localparam int HISTORY = 16;
  localparam int HALF_PERIOD = 5;
  localparam int ERROR_PRINT_LIMIT = 30;
  localparam int MAX_BORROW = 4;
  localparam logic [GAP_W-1:0] GAP_MAX = '1;
  localparam coarse_t COARSE_TOP = '1;

  // Calibration run timing: the clear sweep, the cycles from the H-th counted
  // hit to the last cycle before the build, and the build with its writes
  localparam int CLEAR_CYCLES = TABLE_DEPTH;
  localparam int BUILD_DELAY = 2;
  localparam int BUILD_CYCLES = TABLE_DEPTH + 3;
  localparam int HITS_LOG2_MIN = 8;
  localparam int HITS_LOG2_MAX = 24;
  localparam longint BIN_MAX = (64'd1 << HIST_W) - 1;
  localparam int MIN_CODE_HITS = 20;

  // One fine unit in picoseconds, at 384 MHz
  localparam real UNIT_PS = 1.0e6 / 384.0 / 4096.0;
  localparam real INL_LIMIT_PS = 4.0;
  localparam real RMS_MARGIN_PS = 1.0;

  typedef enum {
    CAL_IDLE,
    CAL_RUN,
    CAL_BACKGROUND,
    CAL_HOLD
  } cal_state_e;

  typedef enum {
    UNIT_IDLE,
    UNIT_CLEAR,
    UNIT_COUNT,
    UNIT_BUILD,
    UNIT_BUILT
  } unit_state_e;

  typedef struct {
    longint due;
    bit accepted;
    time_t stamp;
    logic [CODE_W-1:0] code;
    logic [GAP_W-1:0] gap;
    logic bank;
    coarse_t coarse;
    int unsigned entry;
    int signed skew;
    longint elapsed;
  } expect_t;

  typedef struct {
    bit accepted;
    time_t stamp;
    logic [GAP_W-1:0] gap;
    logic bank;
  } seen_t;

  // Design under test
  logic clk;
  logic rst_n;
  logic [NUM_INPUTS-1:0][TAPS-1:0] therm;
  logic [NUM_INPUTS-1:0] hit;
  coarse_t count;

  abq_tdc_ctl_if ctl ();
  abq_raw_event_if raw[NUM_INPUTS] ();
  abq_timed_event_if timed ();
  abq_bg_sample_if bg ();

  abq_timebase u_timebase (
      .clk  (clk),
      .rst_n(rst_n),
      .ctl  (ctl),
      .count(count)
  );

  for (genvar i = 0; i < NUM_INPUTS; i++) begin : g_fe
    abq_tdc_fe u_fe (
        .clk   (clk),
        .rst_n (rst_n),
        .therm (therm[i]),
        .hit   (hit[i]),
        .count (count),
        .enable(ctl.ch_en[i]),
        .raw   (raw[i])
    );
  end

  logic [NUM_INPUTS-1:0] raw_ready;

  for (genvar i = 0; i < NUM_INPUTS; i++) begin : g_raw_ready
    assign raw_ready[i] = raw[i].tables_ready;
  end

  abq_tdc_cal u_cal (
      .clk  (clk),
      .rst_n(rst_n),
      .raw  (raw),
      .count(count),
      .ctl  (ctl),
      .bg   (bg),
      .timed(timed)
  );

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = !clk;
  end

  // Test state
  string test_name;
  int errors;
  longint cycle_count;
  longint max_cycles;
  tdc_delay_line line[NUM_INPUTS];

  // Statistics
  longint events_checked;
  longint drops_checked;
  longint window_accesses;
  longint window_refusals;
  longint refusals_seen;
  longint loads_seen;
  longint all_inputs_cycles;
  longint count_wraps;
  longint bank_events[2];
  longint borrow_events[MAX_BORROW+1];

  // Stimulus
  bit traffic_on;
  bit floor_on;
  bit bubbles_on;
  bit junk_on;
  bit background_on;
  int unsigned background_permille;
  int unsigned rate_permille[NUM_INPUTS];
  bit floor_phase[NUM_INPUTS];
  bit planned[NUM_INPUTS];
  logic [TAPS-1:0] planned_therm[NUM_INPUTS];
  longint driven_elapsed[NUM_INPUTS];

  // Explicit checks of some tests
  bit check_all_equal;
  bit log_on;
  seen_t seen_q[NUM_INPUTS][$];

  // Reference model
  bit model_on;
  bit reset_prev;
  bit ready_seen;
  longint release_cycle;
  coarse_t model_count;
  bit model_refused;
  logic [NUM_INPUTS-1:0] model_bank;
  logic [NUM_INPUTS-1:0] took_last;
  bit has_last[NUM_INPUTS];
  time_t last_time[NUM_INPUTS];
  int unsigned model_table[NUM_INPUTS][2][TABLE_DEPTH];
  coarse_t count_hist[HISTORY];
  logic [NUM_INPUTS-1:0] strobe_hist[HISTORY];
  logic [NUM_INPUTS-1:0] enable_hist[HISTORY];
  logic [NUM_INPUTS-1:0] take_hist[HISTORY];
  logic [CODE_W-1:0] code_hist[HISTORY][NUM_INPUTS];
  longint elapsed_hist[HISTORY][NUM_INPUTS];
  expect_t expect_q[NUM_INPUTS][$];

  // Calibration model
  unit_state_e unit_state[NUM_INPUTS];
  longint unit_until[NUM_INPUTS];
  bit unit_restart[NUM_INPUTS];
  int unit_log2[NUM_INPUTS];
  int unit_next_log2[NUM_INPUTS];
  longint unit_hits[NUM_INPUTS];
  longint hist_model[NUM_INPUTS][TABLE_DEPTH];
  int unsigned span_pending[NUM_INPUTS];
  int unsigned model_span[NUM_INPUTS];
  bit built_bank[NUM_INPUTS];
  longint builds_done[NUM_INPUTS];
  cal_state_e cal_state_model;
  bit run_model;
  bit done_model;
  bit done_pulse_model;
  logic [NUM_INPUTS-1:0] run_mask_model;
  int run_log2_model;
  bit swap_pending_model;
  bit raw_valid_now[NUM_INPUTS];
  logic [CODE_W-1:0] raw_code_now[NUM_INPUTS];
  bit background_valid_model[NUM_INPUTS];
  logic [CODE_W-1:0] background_code_model[NUM_INPUTS];
  longint last_counted[NUM_INPUTS];
  longint swaps_deferred;
  longint auto_swaps;
  longint background_counted;
  longint background_skipped;
  longint done_pulses;

  // Accuracy figures
  string dump_dir;
  bit accuracy_on;
  real error_sum[NUM_INPUTS][TAPS+1];
  longint error_count[NUM_INPUTS][TAPS+1];
  real error_square[NUM_INPUTS];

  function automatic void fail(input string message);
    errors++;
    if (errors <= ERROR_PRINT_LIMIT) begin
      $error("cycle %0d: %s", cycle_count, message);
    end
  endfunction

  function automatic void require(input bit condition, input string message);
    if (!condition) begin
      fail(message);
    end
  endfunction

  function automatic int history_slot(input longint cycle);
    return int'(cycle % HISTORY);
  endfunction

  // Hit driver, after every edge and after the test's own changes
  function automatic logic [TAPS-1:0] idle_snapshot();
    logic [TAPS-1:0] bits;
    bits = '0;
    if (junk_on) begin
      for (int word = 0; word < TAPS / 32; word++) begin
        bits[word*32+:32] = $urandom();
      end
    end
    return bits;
  endfunction

  function automatic void apply_hits();
    bit strobe;
    for (int i = 0; i < NUM_INPUTS; i++) begin
      driven_elapsed[i] = -1;
      if (planned[i]) begin
        hit[i] = 1'b1;
        therm[i] = planned_therm[i];
        planned[i] = 1'b0;
      end else begin
        if (!traffic_on) begin
          strobe = 1'b0;
        end else if (floor_on) begin
          strobe = floor_phase[i];
          floor_phase[i] = !floor_phase[i];
        end else begin
          strobe = ($urandom_range(999, 0) < rate_permille[i]);
        end
        hit[i] = strobe;
        if (strobe) begin
          driven_elapsed[i] = line[i].random_elapsed();
          therm[i] = line[i].snapshot(driven_elapsed[i], bubbles_on);
        end else begin
          therm[i] = idle_snapshot();
        end
      end
    end
  endfunction

  // Out-of-gate samples as the slot map gives them, sometimes one input on
  // both lanes
  function automatic void apply_background();
    int unsigned input_index;
    for (int lane = 0; lane < LANES; lane++) begin
      bg.valid[lane] = background_on && ($urandom_range(999, 0) < background_permille);
      input_index = $urandom_range(NUM_DATA_INPUTS - 1, 0);
      if (lane == 1 && bg.valid[0] && $urandom_range(3, 0) == 0) begin
        input_index = bg.input_id[0];
      end
      bg.input_id[lane] = INPUT_W'(input_index);
      bg.code[lane] = CODE_W'(line[input_index].code_of(line[input_index].random_elapsed()));
    end
  endfunction

  always begin
    @(posedge clk);
    #2;
    apply_hits();
    apply_background();
  end

  // Model of the time base, the take rule, the lookup and the dead time
  function automatic void reset_tables();
    for (int i = 0; i < NUM_INPUTS; i++) begin
      for (int bank = 0; bank < 2; bank++) begin
        for (int addr = 0; addr < TABLE_DEPTH; addr++) begin
          model_table[i][bank][addr] = linear_entry(addr);
        end
      end
    end
  endfunction

  function automatic void lookup(input int i, input coarse_t coarse, input logic [CODE_W-1:0] code,
                                 input longint elapsed);
    expect_t item;
    int unsigned dead_cycles;
    time_t distance;
    coarse_t borrow;
    item.due = cycle_count + LOOKUP_LATENCY;
    item.code = code;
    item.coarse = coarse;
    item.elapsed = elapsed;
    item.bank = model_bank[i];
    item.entry = model_table[i][item.bank][table_address(code)];
    item.skew = int'($signed(ctl.skew[i]));
    item.stamp = reference_time(coarse, item.entry, item.skew);
    dead_cycles = (ctl.dead_time < DEAD_TIME_FLOOR) ? DEAD_TIME_FLOOR : ctl.dead_time;
    distance = item.stamp - last_time[i];
    if (!has_last[i]) begin
      item.accepted = 1'b1;
      item.gap = GAP_MAX;
    end else begin
      item.accepted = (distance >= (time_t'(dead_cycles) << FINE_W));
      item.gap = ((distance >> FINE_W) > time_t'(GAP_MAX)) ? GAP_MAX : GAP_W'(distance >> FINE_W);
    end
    if (item.accepted) begin
      has_last[i]  = 1'b1;
      last_time[i] = item.stamp;
    end
    borrow = coarse - item.stamp[TIME_W-1:FINE_W];
    if (borrow <= MAX_BORROW) begin
      borrow_events[borrow]++;
    end
    expect_q[i].push_back(item);
  endfunction

  function automatic void check_outputs();
    expect_t item;
    bit due;
    time_t base;
    time_t first_base;
    for (int i = 0; i < NUM_INPUTS; i++) begin
      if (expect_q[i].size() > 0 && expect_q[i][0].due < cycle_count) begin
        fail($sformatf("input %0d: event due in cycle %0d never came", i, expect_q[i][0].due));
        void'(expect_q[i].pop_front());
      end
      due = (expect_q[i].size() > 0 && expect_q[i][0].due == cycle_count);
      if (!due) begin
        if (timed.valid[i] !== 1'b0 || ctl.dead_time_drop[i] !== 1'b0) begin
          fail($sformatf(
               "input %0d: unexpected output (valid %b, drop %b)",
               i,
               timed.valid[i],
               ctl.dead_time_drop[i]
               ));
        end
        continue;
      end
      item = expect_q[i].pop_front();
      if (!item.accepted) begin
        drops_checked++;
        if (ctl.dead_time_drop[i] !== 1'b1 || timed.valid[i] !== 1'b0) begin
          fail($sformatf(
               "input %0d: expected a dead-time drop (valid %b, drop %b)",
               i,
               timed.valid[i],
               ctl.dead_time_drop[i]
               ));
        end
      end else begin
        events_checked++;
        bank_events[item.bank]++;
        if (timed.valid[i] !== 1'b1 || ctl.dead_time_drop[i] !== 1'b0) begin
          fail($sformatf(
               "input %0d: expected an event (valid %b, drop %b)",
               i,
               timed.valid[i],
               ctl.dead_time_drop[i]
               ));
        end else if (timed.timed[i].time_stamp !== item.stamp || timed.timed[i].code !== item.code
                     || timed.timed[i].gap !== item.gap || timed.timed[i].bank !== item.bank) begin
          fail($sformatf(
               {
                 "input %0d: got t %h code %0d gap %0d bank %0d, ",
                 "expected t %h code %0d gap %0d bank %0d (coarse %h entry %0d skew %0d)"
               },
               i,
               timed.timed[i].time_stamp,
               timed.timed[i].code,
               timed.timed[i].gap,
               timed.timed[i].bank,
               item.stamp,
               item.code,
               item.gap,
               item.bank,
               item.coarse,
               item.entry,
               item.skew
               ));
        end
      end
      if (accuracy_on && item.accepted && item.elapsed >= 0) begin
        record_error(i, item);
      end
      if (log_on) begin
        seen_q[i].push_back('{item.accepted, timed.timed[i].time_stamp, timed.timed[i].gap,
                            timed.timed[i].bank});
      end
    end

    // Nine inputs in one cycle with equal codes
    if (check_all_equal && timed.valid === '1) begin
      all_inputs_cycles++;
      for (int i = 0; i < NUM_INPUTS; i++) begin
        base = timed.timed[i].time_stamp - time_t'(longint'($signed(ctl.skew[i])));
        if (i == 0) begin
          first_base = base;
        end else if (base !== first_base || timed.timed[i].code !== timed.timed[0].code) begin
          fail($sformatf("input %0d differs from input 0 in a cycle of equal hits", i));
        end
      end
    end
  endfunction

  function automatic void check_time_base();
    if (ctl.count !== model_count || count !== model_count) begin
      fail($sformatf("count %h, expected %h", ctl.count, model_count));
    end
    if (ctl.preload_refused !== model_refused) begin
      fail($sformatf("preload_refused %b, expected %b", ctl.preload_refused, model_refused));
    end
    if (model_refused) begin
      refusals_seen++;
    end
    if (rst_n && cycle_count - release_cycle >= TOTAL_LATENCY
        && timed.capture_coarse !== count_hist[history_slot(
            cycle_count-TOTAL_LATENCY
        )]) begin
      fail($sformatf(
           "capture_coarse %h, expected %h",
           timed.capture_coarse,
           count_hist[history_slot(
               cycle_count-TOTAL_LATENCY
           )]
           ));
    end
  endfunction

  function automatic void check_ready();
    longint since_release;
    if (!rst_n) begin
      return;
    end
    since_release = cycle_count - release_cycle;
    if (ctl.tables_ready === 1'b1) begin
      ready_seen = 1'b1;
    end else if (ready_seen) begin
      fail("tables_ready fell without a reset");
    end
    if (since_release < FILL_CYCLES && ctl.tables_ready !== 1'b0) begin
      fail($sformatf("tables_ready high %0d cycles after reset, before the fill", since_release));
    end
    if (since_release >= FILL_CYCLES_MAX && ctl.tables_ready !== 1'b1) begin
      fail($sformatf("tables_ready still low %0d cycles after reset", since_release));
    end
    if (raw_ready !== {NUM_INPUTS{ctl.tables_ready}}) begin
      fail("raw tables_ready differs from the status");
    end
    if (ctl.active_bank !== model_bank) begin
      fail($sformatf("active_bank %b, expected %b", ctl.active_bank, model_bank));
    end
    if (ctl.cal_busy !== run_model || ctl.cal_done !== done_model
        || ctl.cal_done_pulse !== done_pulse_model) begin
      fail($sformatf(
           "busy %b done %b done pulse %b, expected %b %b %b",
           ctl.cal_busy,
           ctl.cal_done,
           ctl.cal_done_pulse,
           run_model,
           done_model,
           done_pulse_model
           ));
    end
    for (int i = 0; i < NUM_INPUTS; i++) begin
      if (ctl.span_taps[i] !== CODE_W'(model_span[i])) begin
        fail($sformatf("input %0d: span %0d, expected %0d", i, ctl.span_taps[i], model_span[i]));
      end
    end
  endfunction

  function automatic void model_reset();
    int slot;
    slot = history_slot(cycle_count);
    for (int i = 0; i < NUM_INPUTS; i++) begin
      while (expect_q[i].size() > 0 && expect_q[i][$].due > cycle_count) begin
        void'(expect_q[i].pop_back());
      end
      has_last[i] = 1'b0;
    end
    take_hist[slot] = '0;
    take_hist[history_slot(cycle_count+HISTORY-1)] = '0;
    took_last = '0;
    model_bank = '0;
    model_count = '0;
    model_refused = 1'b0;
    reset_tables();
    for (int i = 0; i < NUM_INPUTS; i++) begin
      unit_state[i] = UNIT_IDLE;
      unit_restart[i] = 1'b0;
      unit_log2[i] = HITS_LOG2_MIN;
      unit_next_log2[i] = HITS_LOG2_MIN;
      model_span[i] = 0;
    end
    cal_state_model = CAL_IDLE;
    run_model = 1'b0;
    done_model = 1'b0;
    done_pulse_model = 1'b0;
    run_mask_model = '0;
    run_log2_model = HITS_LOG2_MIN;
    swap_pending_model = 1'b0;
    for (int i = 0; i < NUM_INPUTS; i++) begin
      background_valid_model[i] = 1'b0;
      raw_valid_now[i] = 1'b0;
      last_counted[i] = -10;
    end
  endfunction

  // Histogram arithmetic of the specification:
  // c[a] = min(4096, ((2 * sum_{k<a} h_k + h_a) * 2048) >> HITS_LOG2)
  function automatic void build_table(input int i);
    longint sum;
    longint value;
    longint entry;
    int unsigned span;
    built_bank[i] = !model_bank[i];
    sum = 0;
    span = 0;
    for (int addr = 0; addr < TABLE_DEPTH; addr++) begin
      value = 2 * sum + hist_model[i][addr];
      entry = (value * 2048) >> unit_log2[i];
      model_table[i][built_bank[i]][addr] = (entry > TABLE_MAX) ? TABLE_MAX : int'(entry);
      sum += hist_model[i][addr];
      if (hist_model[i][addr] != 0) begin
        span = addr + 1;
      end
    end
    span_pending[i] = span;
  endfunction

  function automatic int clamp_log2(input int value);
    return (value < HITS_LOG2_MIN) ? HITS_LOG2_MIN : (value > HITS_LOG2_MAX) ? HITS_LOG2_MAX : value;
  endfunction

  // A hit that reaches the calibration in this cycle
  function automatic void count_hit(input int i, input logic [CODE_W-1:0] code);
    raw_valid_now[i] = 1'b1;
    raw_code_now[i]  = code;
  endfunction

  // One sample into a unit's histogram. A sample right behind a counted one
  // finds the histogram port busy and is skipped.
  function automatic void count_sample(input int i, input logic [CODE_W-1:0] code,
                                       input bit from_background);
    int unsigned addr;
    if (unit_state[i] != UNIT_COUNT || unit_hits[i] >= (64'd1 << unit_log2[i])) begin
      return;
    end
    if (last_counted[i] == cycle_count - 1) begin
      if (from_background) begin
        background_skipped++;
      end else begin
        fail($sformatf("input %0d: two hits counted in consecutive cycles", i));
      end
      return;
    end
    addr = table_address(code);
    if (hist_model[i][addr] < BIN_MAX) begin
      hist_model[i][addr]++;
    end
    unit_hits[i]++;
    last_counted[i] = cycle_count;
    if (from_background) begin
      background_counted++;
    end
    if (unit_hits[i] == (64'd1 << unit_log2[i])) begin
      unit_until[i] = cycle_count;
    end
  endfunction

  // Runs, background passes, units and swaps, from this cycle to the next
  function automatic void cal_model_step();
    logic [NUM_INPUTS-1:0] background_mask;
    logic [NUM_INPUTS-1:0] unit_start;
    logic [NUM_INPUTS-1:0] unit_stop;
    bit start;
    bit building_any;
    bit swap_request;
    bit swap_now;
    bit run_built;
    bit background_built;
    bit background_active;
    bit background_enable;
    bit background_go;
    bit background_again;
    bit auto_request;
    int clamped;

    start = (ctl.cal_start === 1'b1);
    background_enable = (ctl.cal_bg_enable === 1'b1);
    background_mask = run_mask_model & NUM_INPUTS'((1 << NUM_DATA_INPUTS) - 1);
    building_any = 1'b0;
    run_built = 1'b1;
    background_built = 1'b1;
    for (int i = 0; i < NUM_INPUTS; i++) begin
      if (unit_state[i] == UNIT_BUILD) begin
        building_any = 1'b1;
      end
      if (run_mask_model[i] && unit_state[i] != UNIT_BUILT) begin
        run_built = 1'b0;
      end
      if (background_mask[i] && unit_state[i] != UNIT_BUILT) begin
        background_built = 1'b0;
      end
    end
    background_active = (cal_state_model == CAL_BACKGROUND) || (cal_state_model == CAL_HOLD);
    background_go = (cal_state_model == CAL_IDLE) && done_model && background_enable
        && (background_mask != '0);
    auto_request = background_active && background_enable && background_built
        && (ctl.cal_auto_swap === 1'b1);

    // A swap waits while any shadow bank is being built
    swap_request = (ctl.cal_swap === 1'b1) || auto_request;
    swap_now = 1'b0;
    if (building_any) begin
      if (swap_request) begin
        swaps_deferred++;
      end
      swap_pending_model ^= swap_request;
    end else begin
      swap_now = swap_pending_model ^ swap_request;
      if (swap_now) begin
        model_bank = ~model_bank;
        if (auto_request) begin
          auto_swaps++;
        end
      end
      swap_pending_model = 1'b0;
    end
    background_again = background_active && background_enable && background_built
        && ((ctl.cal_auto_swap === 1'b1) || swap_now);

    // Unit commands
    unit_start = '0;
    unit_stop = '0;
    if (start) begin
      unit_start = ctl.cal_mask;
      unit_stop  = ~ctl.cal_mask;
    end else if (background_go || background_again) begin
      unit_start = background_mask;
    end else if (background_active && !background_enable) begin
      unit_stop = background_mask;
    end

    // Samples of this cycle
    for (int i = 0; i < NUM_INPUTS; i++) begin
      if (!unit_start[i] && !unit_stop[i]) begin
        if (background_active && background_valid_model[i]) begin
          count_sample(i, background_code_model[i], 1'b1);
        end else if (!background_active && raw_valid_now[i]) begin
          count_sample(i, raw_code_now[i], 1'b0);
        end
      end
      raw_valid_now[i] = 1'b0;
    end

    // Background samples for the next cycle, lane 0 first
    for (int i = 0; i < NUM_INPUTS; i++) begin
      background_valid_model[i] = 1'b0;
      for (int lane = LANES - 1; lane >= 0; lane--) begin
        if (bg.valid[lane] === 1'b1 && bg.input_id[lane] == INPUT_W'(i)) begin
          background_valid_model[i] = 1'b1;
          background_code_model[i]  = bg.code[lane];
        end
      end
    end

    // Run status
    clamped = clamp_log2(int'(ctl.cal_hits_log2));
    done_pulse_model = 1'b0;
    if (start) begin
      cal_state_model = CAL_RUN;
      done_model = 1'b0;
      run_mask_model = ctl.cal_mask;
      run_log2_model = clamped;
    end else begin
      case (cal_state_model)
        CAL_RUN: begin
          if (run_built) begin
            cal_state_model = CAL_IDLE;
            done_model = 1'b1;
            done_pulse_model = 1'b1;
            done_pulses++;
          end
        end
        CAL_IDLE: begin
          if (background_go) begin
            cal_state_model = CAL_BACKGROUND;
          end
        end
        CAL_BACKGROUND: begin
          if (!background_enable) begin
            cal_state_model = CAL_IDLE;
          end else if (background_built && !background_again) begin
            cal_state_model = CAL_HOLD;
          end
        end
        default: begin
          if (!background_enable) begin
            cal_state_model = CAL_IDLE;
          end else if (background_again) begin
            cal_state_model = CAL_BACKGROUND;
          end
        end
      endcase
    end
    run_model = (cal_state_model == CAL_RUN);

    // Units
    for (int i = 0; i < NUM_INPUTS; i++) begin
      case (unit_state[i])
        UNIT_BUILD: begin
          if (unit_start[i]) begin
            unit_restart[i]   = 1'b1;
            unit_next_log2[i] = start ? clamped : run_log2_model;
          end else if (unit_stop[i]) begin
            unit_restart[i] = 1'b0;
          end
          if (cycle_count == unit_until[i]) begin
            model_span[i] = span_pending[i];
            builds_done[i]++;
            if (unit_restart[i]) begin
              unit_state[i] = UNIT_CLEAR;
              unit_until[i] = cycle_count + CLEAR_CYCLES;
              unit_log2[i]  = unit_next_log2[i];
            end else begin
              unit_state[i] = UNIT_BUILT;
            end
            unit_restart[i] = 1'b0;
          end
        end
        UNIT_COUNT: begin
          if (unit_start[i]) begin
            unit_state[i] = UNIT_CLEAR;
            unit_until[i] = cycle_count + CLEAR_CYCLES;
            unit_log2[i]  = start ? clamped : run_log2_model;
          end else if (unit_stop[i]) begin
            unit_state[i] = UNIT_IDLE;
          end else if (unit_hits[i] == (64'd1 << unit_log2[i])
                       && cycle_count == unit_until[i] + BUILD_DELAY) begin
            unit_state[i] = UNIT_BUILD;
            unit_until[i] = cycle_count + BUILD_CYCLES;
            build_table(i);
          end
        end
        UNIT_CLEAR: begin
          if (unit_start[i]) begin
            unit_until[i] = cycle_count + CLEAR_CYCLES;
            unit_log2[i]  = start ? clamped : run_log2_model;
          end else if (unit_stop[i]) begin
            unit_state[i] = UNIT_IDLE;
          end else if (cycle_count == unit_until[i]) begin
            unit_state[i] = UNIT_COUNT;
            unit_hits[i]  = 0;
            for (int addr = 0; addr < TABLE_DEPTH; addr++) begin
              hist_model[i][addr] = 0;
            end
          end
        end
        default: begin
          if (unit_start[i]) begin
            unit_state[i] = UNIT_CLEAR;
            unit_until[i] = cycle_count + CLEAR_CYCLES;
            unit_log2[i]  = start ? clamped : run_log2_model;
          end else if (unit_stop[i]) begin
            unit_state[i] = UNIT_IDLE;
          end
        end
      endcase
    end
  endfunction

  // Timestamp error against the latch model's true edge, in fine units.
  // The skew is zero, so the error is (elapsed - D_0) - c[a].
  function automatic void record_error(input int i, input expect_t item);
    time_t offset;
    longint measured;
    real error;
    offset = item.stamp - {item.coarse, FINE_W'(0)};
    measured = longint'({{(64 - TIME_W) {offset[TIME_W-1]}}, offset});
    error = real'(item.elapsed - line[i].first_tap()) / 65536.0 + real'(measured);
    error_sum[i][item.code] += error;
    error_count[i][item.code]++;
    error_square[i] += error * error;
  endfunction

  function automatic void model_step();
    int slot;
    int take_slot;
    int port_slot;
    logic [NUM_INPUTS-1:0] take;
    bit load_allowed;
    slot = history_slot(cycle_count);

    if (rst_n && reset_prev) begin
      release_cycle = cycle_count;
      reset_prev = 1'b0;
      ready_seen = 1'b0;
    end

    if (model_on) begin
      check_outputs();
      check_time_base();
      check_ready();
    end

    // Port cycle
    count_hist[slot]  = model_count;
    strobe_hist[slot] = hit;
    enable_hist[slot] = ctl.ch_en;
    for (int i = 0; i < NUM_INPUTS; i++) begin
      code_hist[slot][i] = CODE_W'($countones(therm[i]));
      elapsed_hist[slot][i] = driven_elapsed[i];
    end

    // Take stage
    take = '0;
    if (rst_n && cycle_count >= TAKE_DELAY) begin
      for (int i = 0; i < NUM_INPUTS; i++) begin
        take[i] = strobe_hist[history_slot(cycle_count-TAKE_DELAY)][i] && ctl.ch_en[i] &&
            (ctl.tables_ready === 1'b1) && !took_last[i];
      end
    end
    took_last = take;
    take_hist[slot] = take;

    // Lookup of the hits taken two cycles ago
    if (model_on && cycle_count >= FE_LATENCY) begin
      take_slot = history_slot(cycle_count - (FE_LATENCY - TAKE_DELAY));
      port_slot = history_slot(cycle_count - FE_LATENCY);
      for (int i = 0; i < NUM_INPUTS; i++) begin
        if (take_hist[take_slot][i]) begin
          lookup(i, count_hist[port_slot], code_hist[port_slot][i], elapsed_hist[port_slot][i]);
          count_hit(i, code_hist[port_slot][i]);
        end
        if (!enable_hist[take_slot][i]) begin
          has_last[i] = 1'b0;
        end
      end
    end

    // Next cycle
    if (!rst_n) begin
      model_reset();
      model_on   = 1'b1;
      reset_prev = 1'b1;
    end else begin
      load_allowed  = !ctl.run && ctl.ch_en == '0;
      model_refused = ctl.preload_load && !load_allowed;
      if (ctl.preload_load && load_allowed) begin
        model_count = ctl.preload;
        loads_seen++;
      end else begin
        if (model_count == COARSE_TOP) begin
          count_wraps++;
        end
        model_count = model_count + 1'b1;
      end
      cal_model_step();
    end
  endfunction

  always @(posedge clk) begin
    model_step();
    cycle_count++;
    if (cycle_count > max_cycles) begin
      $fatal(1, "watchdog: test %s ran past %0d cycles", test_name, max_cycles);
    end
  end

  // Test steps
  task automatic cycle(input int cycles = 1);
    repeat (cycles) begin
      @(posedge clk);
      #1;
    end
  endtask

  task automatic reset_dut(input int cycles);
    rst_n = 1'b0;
    cycle(cycles);
    rst_n = 1'b1;
  endtask

  task automatic wait_ready();
    while (ctl.tables_ready !== 1'b1) begin
      cycle();
    end
  endtask

  function automatic bit quiet();
    for (int i = 0; i < NUM_INPUTS; i++) begin
      if (expect_q[i].size() > 0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic drain();
    traffic_on = 1'b0;
    cycle(TOTAL_LATENCY + 2);
    require(quiet(), "events still expected after the pipeline drained");
  endtask

  task automatic swap();
    ctl.cal_swap = 1'b1;
    cycle();
    ctl.cal_swap = 1'b0;
  endtask

  task automatic preload(input coarse_t value);
    ctl.preload = value;
    ctl.preload_load = 1'b1;
    cycle();
    ctl.preload_load = 1'b0;
  endtask

  function automatic void plan_snapshot(input int i, input logic [TAPS-1:0] bits);
    planned[i] = 1'b1;
    planned_therm[i] = bits;
  endfunction

  function automatic void plan_code(input int i, input int unsigned code);
    longint elapsed;
    elapsed = line[i].elapsed_for_code(code);
    if (elapsed < 0) begin
      $fatal(1, "code %0d cannot be reached on input %0d", code, i);
    end
    plan_snapshot(i, line[i].clean_snapshot(elapsed));
  endfunction

  // Strobes with this code on the inputs of the mask, in the current cycle
  task automatic hit_code(input logic [NUM_INPUTS-1:0] mask, input int unsigned code);
    for (int i = 0; i < NUM_INPUTS; i++) begin
      if (mask[i]) begin
        plan_code(i, code);
      end
    end
    cycle();
  endtask

  function automatic bit building_bank(input int unsigned input_index, input bit bank);
    return (input_index < NUM_INPUTS) && (unit_state[input_index] == UNIT_BUILD)
        && (bank != model_bank[input_index]);
  endfunction

  task automatic window_access(input bit write, input int unsigned input_index, input bit bank,
                               input int unsigned addr, input int unsigned wdata, output bit error,
                               output int unsigned rdata);
    bit ready_at_request;
    bit expect_error;
    bit bank_built;
    bit read_waits;
    int waited;
    ready_at_request = (ctl.tables_ready === 1'b1);
    ctl.table_request = 1'b1;
    ctl.table_write = write;
    ctl.table_input = INPUT_W'(input_index);
    ctl.table_bank = bank;
    ctl.table_addr = TABLE_ADDR_W'(addr);
    ctl.table_wdata = TABLE_W'(wdata);
    cycle();
    ctl.table_request = 1'b0;

    // The bank a build is writing is closed while it is written. A read
    // waits a cycle behind a lookup of its input, and is checked then.
    bank_built = building_bank(input_index, bank);
    read_waits = !write && (input_index < NUM_INPUTS) &&
        take_hist[history_slot(cycle_count-(FE_LATENCY-TAKE_DELAY))][input_index];
    waited = 1;
    while (ctl.table_ack !== 1'b1) begin
      cycle();
      waited++;
      if (waited == 2 && read_waits) begin
        bank_built = building_bank(input_index, bank);
      end
      if (waited > WINDOW_TIMEOUT) begin
        $fatal(1, "table window gave no answer in %0d cycles", WINDOW_TIMEOUT);
      end
    end
    error = ctl.table_error;
    rdata = ctl.table_rdata;
    expect_error = (input_index >= NUM_INPUTS) || (addr >= TABLE_DEPTH);
    if (!expect_error && write && bank == model_bank[input_index]) begin
      expect_error = 1'b1;
    end
    if (bank_built) begin
      expect_error = 1'b1;
    end
    if (error !== expect_error) begin
      fail($sformatf(
           "table %s input %0d bank %0d addr %0d: error %b, expected %b",
           write ? "write" : "read",
           input_index,
           bank,
           addr,
           error,
           expect_error
           ));
    end else if (!error && !write && rdata !== model_table[input_index][bank][addr]) begin
      fail($sformatf(
           "table read input %0d bank %0d addr %0d: %0d, expected %0d",
           input_index,
           bank,
           addr,
           rdata,
           model_table[input_index][bank][addr]
           ));
    end
    if (!error && write) begin
      model_table[input_index][bank][addr] = wdata;
    end
    if (ready_at_request && waited > WINDOW_CYCLES_MAX) begin
      fail($sformatf("table window took %0d cycles", waited));
    end
    window_accesses++;
    if (error) begin
      window_refusals++;
    end
    cycle();
  endtask

  task automatic table_write(input int unsigned input_index, input bit bank,
                             input int unsigned addr, input int unsigned wdata);
    bit error;
    int unsigned rdata;
    window_access(1'b1, input_index, bank, addr, wdata, error, rdata);
  endtask

  task automatic table_read(input int unsigned input_index, input bit bank,
                            input int unsigned addr);
    bit error;
    int unsigned rdata;
    window_access(1'b0, input_index, bank, addr, 0, error, rdata);
  endtask

  task automatic random_skews();
    for (int i = 0; i < NUM_INPUTS; i++) begin
      ctl.skew[i] = SKEW_W'($urandom_range(2 ** SKEW_W - 1, 0));
    end
  endtask

  task automatic start(input bit wait_for_tables = 1'b1);
    reset_dut(4);
    if (wait_for_tables) begin
      wait_ready();
    end
  endtask

  // Tests
  task automatic test_all_equal();
    logic [TAPS-1:0] bits;
    ctl.ch_en = '1;
    ctl.dead_time = 2;
    ctl.skew = '0;
    start();
    check_all_equal = 1'b1;
    for (int pass = 0; pass < 2; pass++) begin
      repeat (60) begin
        bits = line[0].snapshot(line[0].random_elapsed(), 1'b1);
        for (int i = 0; i < NUM_INPUTS; i++) begin
          plan_snapshot(i, bits);
        end
        cycle();
        cycle($urandom_range(5, 3));
      end
      drain();
      random_skews();
    end
    require(all_inputs_cycles == 120, $sformatf("%0d cycles with all ten events", all_inputs_cycles));
  endtask

  task automatic test_edge_past_end();
    int unsigned top;
    longint elapsed;
    ctl.ch_en = '0;
    ctl.dead_time = 2;
    start();
    ctl.skew[0] = SKEW_W'(-8192);
    ctl.skew[1] = SKEW_W'(-8191);
    ctl.skew[2] = SKEW_W'(-4097);
    ctl.skew[3] = SKEW_W'(-4096);
    ctl.skew[4] = SKEW_W'(-1);
    ctl.skew[5] = SKEW_W'(0);
    ctl.skew[6] = SKEW_W'(1);
    ctl.skew[7] = SKEW_W'(8191);
    ctl.skew[8] = SKEW_W'(-8192);

    // Entries close to a whole period at the top of every shadow table
    for (int i = 0; i < NUM_INPUTS; i++) begin
      top = line[i].max_code();
      for (int addr = int'(top) - 10; addr < TABLE_DEPTH; addr++) begin
        table_write(i, 1'b1, addr, (addr >= int'(top) - 2) ? TABLE_MAX : TABLE_MAX - 1);
      end
    end
    swap();

    // Run across the counter wrap
    preload(COARSE_TOP - 2);
    ctl.ch_en = '1;
    for (int round = 0; round < 40; round++) begin
      for (int i = 0; i < NUM_INPUTS; i++) begin
        elapsed = line[i].first_tap() + TICKS_PER_PERIOD;
        if (round % 4 != 0) begin
          elapsed -= longint'($urandom_range(3000, 0));
        end
        plan_snapshot(i, line[i].snapshot(elapsed, round % 2 == 1));
      end
      cycle();
      cycle(2);
    end
    drain();
    require(borrow_events[3] > 0, "no event borrowed three periods");
    require(borrow_events[2] > 0, "no event borrowed two periods");
    require(count_wraps > 0, "the count did not wrap");
  endtask

  task automatic test_floor();
    ctl.ch_en = '1;
    ctl.dead_time = 0;
    random_skews();
    start();
    bubbles_on = 1'b1;
    floor_on   = 1'b1;
    traffic_on = 1'b1;
    cycle(600);
    floor_on = 1'b0;
    for (int i = 0; i < NUM_INPUTS; i++) begin
      rate_permille[i] = 1000;
    end
    cycle(600);
    drain();
    ctl.dead_time = 2;
    traffic_on = 1'b1;
    cycle(400);
    drain();
    require(events_checked > 4000, $sformatf("only %0d events", events_checked));
    require(drops_checked > 100, $sformatf("only %0d dead-time drops", drops_checked));
  endtask

  // Expected outputs logged for one input: accepted flag and gap
  task automatic expect_logged(input int i, input bit accepted, input int unsigned gap,
                               input string label);
    seen_t seen;
    if (seen_q[i].size() == 0) begin
      fail($sformatf("input %0d, %s: no output", i, label));
      return;
    end
    seen = seen_q[i].pop_front();
    if (seen.accepted != accepted || (accepted && seen.gap != GAP_W'(gap))) begin
      fail($sformatf(
           "input %0d, %s: accepted %b gap %0d, expected accepted %b gap %0d",
           i,
           label,
           seen.accepted,
           seen.gap,
           accepted,
           gap
           ));
    end
  endtask

  task automatic test_dead_time();
    int unsigned dead_values[4];
    int unsigned threshold;
    int unsigned code;
    dead_values = '{0, 1, 2, 8};
    code = 20;
    ctl.ch_en = '0;
    ctl.dead_time = 2;
    ctl.skew = '0;
    start();

    // Entry a is a, so codes set the fine part to the unit
    for (int i = 0; i < NUM_INPUTS; i++) begin
      for (int addr = 0; addr < TABLE_DEPTH; addr++) begin
        table_write(i, 1'b1, addr, addr);
      end
    end
    swap();
    log_on = 1'b1;

    foreach (dead_values[index]) begin
      ctl.dead_time = DEAD_TIME_W'(dead_values[index]);
      threshold = (dead_values[index] < DEAD_TIME_FLOOR) ? DEAD_TIME_FLOOR : dead_values[index];
      ctl.ch_en = '1;
      cycle(TAKE_DELAY + 1);
      hit_code('1, code);
      cycle(threshold - 1);
      hit_code('1, code);
      cycle(threshold - 1);
      hit_code('1, code + 1);
      cycle(1);
      hit_code('1, code);
      cycle(threshold - 1);
      hit_code('1, code - 1);
      if (threshold > 2) begin
        cycle(threshold - 2);
        hit_code('1, code);
      end
      cycle(TAKE_DELAY);
      ctl.ch_en = '0;
      drain();
      for (int i = 0; i < NUM_INPUTS; i++) begin
        expect_logged(i, 1'b1, GAP_MAX, "first after enable");
        expect_logged(i, 1'b1, threshold, "exactly the dead time");
        expect_logged(i, 1'b0, 0, "one unit short");
        expect_logged(i, 1'b1, threshold + 2, "two cycles past");
        expect_logged(i, 1'b1, threshold, "one unit over");
        if (threshold > 2) begin
          expect_logged(i, 1'b0, 0, "a cycle short");
        end
      end
    end

    // Gap saturation on input 0
    ctl.dead_time = 2;
    ctl.ch_en = 10'h001;
    cycle(TAKE_DELAY + 1);
    hit_code(10'h001, code);
    cycle(65534 - 1);
    hit_code(10'h001, code);
    cycle(65535 - 1);
    hit_code(10'h001, code);
    cycle(65536 - 1);
    hit_code(10'h001, code);
    cycle(65535 - 1);
    hit_code(10'h001, code + 1);
    cycle(70000 - 1);
    hit_code(10'h001, code);

    // First hit after the input is enabled again
    cycle(2);
    ctl.ch_en = '0;
    cycle();
    ctl.ch_en = 10'h001;
    cycle(TAKE_DELAY);
    hit_code(10'h001, code);
    drain();
    expect_logged(0, 1'b1, GAP_MAX, "first");
    expect_logged(0, 1'b1, 65534, "gap 65534");
    expect_logged(0, 1'b1, 65535, "gap 65535");
    expect_logged(0, 1'b1, 65535, "gap 65536 saturated");
    expect_logged(0, 1'b1, 65534, "gap 65535 less one unit");
    expect_logged(0, 1'b1, 65535, "gap 70000 saturated");
    expect_logged(0, 1'b1, GAP_MAX, "first after enable");
    for (int i = 0; i < NUM_INPUTS; i++) begin
      require(seen_q[i].size() == 0, $sformatf("input %0d: unexpected extra outputs", i));
    end
  endtask

  task automatic test_preload_wrap();
    ctl.ch_en = '0;
    ctl.run = 1'b0;
    ctl.dead_time = 2;
    random_skews();
    start();
    preload(COARSE_TOP - 39);
    ctl.ch_en  = '1;
    bubbles_on = 1'b1;
    for (int i = 0; i < NUM_INPUTS; i++) begin
      rate_permille[i] = 300;
    end
    traffic_on = 1'b1;
    cycle(100);
    drain();
    require(count_wraps == 1, "the count did not wrap once");
    require(loads_seen == 1, "the preload was not taken");
    require(events_checked > 100, "too few events across the wrap");
  endtask

  task automatic test_preload_refused();
    ctl.ch_en = 10'h008;
    ctl.run   = 1'b0;
    start(1'b0);
    cycle(5);
    preload(48'h1234_5678_9ABC);
    cycle(3);
    ctl.ch_en = '0;
    ctl.run   = 1'b1;
    preload(48'h1234_5678_9ABC);
    cycle(3);
    ctl.run = 1'b0;
    preload(48'h0000_FFFF_0000);
    preload(48'h8000_0000_0000);
    cycle(3);

    // In the first cycle after reset
    ctl.ch_en = '1;
    reset_dut(2);
    preload(48'h0000_0000_1000);
    cycle(3);
    ctl.ch_en = '0;
    reset_dut(2);
    preload(48'hFFFF_FFFF_FFF0);
    cycle(30);
    require(refusals_seen == 3, $sformatf("%0d refusals seen, expected 3", refusals_seen));
    require(loads_seen == 3, $sformatf("%0d loads seen, expected 3", loads_seen));
    require(count_wraps == 1, "the count did not wrap after the last load");
  endtask

  task automatic test_swap_load();
    bit shadow;
    ctl.ch_en = '1;
    ctl.dead_time = 2;
    random_skews();
    start();
    bubbles_on = 1'b1;
    floor_on   = 1'b1;
    traffic_on = 1'b1;
    for (int round = 0; round < 3; round++) begin
      shadow = !model_bank[0];
      for (int i = 0; i < NUM_INPUTS; i++) begin
        for (int addr = 0; addr < TABLE_DEPTH; addr++) begin
          table_write(i, shadow, addr, (linear_entry(addr
                      ) + 1 + 3 * i + 17 * round) > TABLE_MAX ? TABLE_MAX : linear_entry(addr
                      ) + 1 + 3 * i + 17 * round);
          if (addr % 16 == 0) begin
            table_read(i, !shadow, $urandom_range(TABLE_DEPTH - 1, 0));
          end
        end
      end
      swap();
      cycle(300);
    end
    drain();
    require(bank_events[0] > 1000 && bank_events[1] > 1000, $sformatf(
            "events per bank %0d and %0d", bank_events[0], bank_events[1]));
  endtask

  task automatic test_window_errors();
    bit error;
    int unsigned rdata;
    ctl.ch_en = '1;
    ctl.dead_time = 2;
    start(1'b0);

    // A write to the shadow bank made active while it waits for the fill
    fork
      table_write(0, 1'b1, 5, 77);
      begin
        cycle(50);
        swap();
      end
    join
    require(window_refusals == 1, "the write to the newly active bank was taken");
    table_read(0, 1'b1, 5);

    // A read in the first cycle after reset waits for the fill
    reset_dut(3);
    table_read(2, 1'b0, TABLE_DEPTH - 1);
    table_read(2, 1'b1, 0);

    // Refused accesses
    for (int i = 0; i < NUM_INPUTS; i++) begin
      table_write(i, model_bank[i], 7, 1234);
      table_read(i, model_bank[i], 7);
    end
    for (int input_index = NUM_INPUTS; input_index < 16; input_index++) begin
      table_write(input_index, 1'b1, 3, 99);
      table_read(input_index, 1'b0, 3);
    end
    for (int addr = TABLE_DEPTH; addr < 256; addr += 7) begin
      table_write(4, !model_bank[4], addr, 5);
      table_read(4, model_bank[4], addr);
    end
    table_write(4, !model_bank[4], 255, 5);
    table_read(4, !model_bank[4], 255);

    // Reads of the active bank and writes of the shadow under traffic
    bubbles_on = 1'b1;
    floor_on   = 1'b1;
    traffic_on = 1'b1;
    for (int access = 0; access < 200; access ++) begin
      table_read($urandom_range(NUM_INPUTS - 1, 0), model_bank[0], $urandom_range(TABLE_DEPTH - 1, 0
                 ));
      table_write($urandom_range(NUM_INPUTS - 1, 0), !model_bank[0], $urandom_range(
                  TABLE_DEPTH - 1, 0), $urandom_range(TABLE_MAX, 0));
    end
    window_access(1'b0, 8, model_bank[8], 191, 0, error, rdata);
    drain();
    require(window_refusals == 1 + NUM_INPUTS + 2 * (16 - NUM_INPUTS) + 2 * 10 + 2, $sformatf(
            "%0d refusals", window_refusals));
  endtask

  task automatic random_window_access();
    int unsigned input_index;
    int unsigned addr;
    bit bank;
    input_index = ($urandom_range(15, 0) == 0) ? $urandom_range(15, NUM_INPUTS) :
        $urandom_range(NUM_INPUTS - 1, 0);
    addr = ($urandom_range(15, 0) == 0) ? $urandom_range(255, TABLE_DEPTH) :
        $urandom_range(TABLE_DEPTH - 1, 0);
    bank = $urandom_range(1, 0);
    if ($urandom_range(1, 0) == 1) begin
      table_write(input_index, bank, addr, $urandom_range(TABLE_MAX, 0));
    end else begin
      table_read(input_index, bank, addr);
    end
  endtask

  // Calibration runs
  task automatic cal_start(input logic [NUM_INPUTS-1:0] mask, input int hits_log2);
    ctl.cal_mask = mask;
    ctl.cal_hits_log2 = 5'(hits_log2);
    ctl.cal_start = 1'b1;
    cycle();
    ctl.cal_start = 1'b0;
  endtask

  task automatic wait_done(input longint bound);
    longint waited;
    waited = 0;
    while (ctl.cal_done !== 1'b1) begin
      cycle();
      waited++;
      if (waited > bound) begin
        $fatal(1, "calibration run not done after %0d cycles", bound);
      end
    end
  endtask

  task automatic wait_building(input int i, input int cycles_left);
    while (!(unit_state[i] == UNIT_BUILD && unit_until[i] - cycle_count >= cycles_left)) begin
      cycle();
    end
  endtask

  function automatic bit any_building();
    for (int i = 0; i < NUM_INPUTS; i++) begin
      if (unit_state[i] == UNIT_BUILD) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Every entry of the banks the runs built, through the window
  task automatic check_built_tables(input logic [NUM_INPUTS-1:0] mask);
    bit error;
    int unsigned rdata;
    int unsigned previous;
    for (int i = 0; i < NUM_INPUTS; i++) begin
      if (!mask[i]) begin
        continue;
      end
      previous = 0;
      for (int addr = 0; addr < TABLE_DEPTH; addr++) begin
        window_access(1'b0, i, built_bank[i], addr, 0, error, rdata);
        require(!error, $sformatf("input %0d: built table read refused", i));
        require(rdata >= previous, $sformatf(
                "input %0d: built table falls at %0d (%0d after %0d)", i, addr, rdata, previous));
        previous = rdata;
      end
    end
  endtask

  // Spans against the latch model: the highest code of the line, less a
  // narrow top bin that drew no hit, or one more after a bubble
  function automatic void check_spans(input logic [NUM_INPUTS-1:0] mask, input bit bubbles);
    int unsigned top;
    for (int i = 0; i < NUM_INPUTS; i++) begin
      if (!mask[i]) begin
        continue;
      end
      top = line[i].max_code();
      require(ctl.span_taps[i] <= top + (bubbles ? 1 : 0) && ctl.span_taps[i] + 2 >= top, $sformatf(
              "input %0d: span %0d, line top code %0d", i, ctl.span_taps[i], top));
    end
  endfunction

  function automatic void clear_errors();
    for (int i = 0; i < NUM_INPUTS; i++) begin
      error_square[i] = 0.0;
      for (int code = 0; code <= TAPS; code++) begin
        error_sum[i][code]   = 0.0;
        error_count[i][code] = 0;
      end
    end
  endfunction

  // INL per code is the mean error of its hits less the mean over all codes
  function automatic void report_accuracy(input bit enforce);
    real mean;
    real inl;
    real inl_max;
    real rms;
    real bound;
    real total_sum;
    longint total;
    real worst_inl;
    real worst_excess;
    real worst_rms;
    real worst_bound;
    worst_inl = 0.0;
    worst_excess = -1.0e9;
    worst_rms = 0.0;
    worst_bound = 0.0;
    for (int i = 0; i < NUM_INPUTS; i++) begin
      total = 0;
      total_sum = 0.0;
      for (int code = 0; code <= TAPS; code++) begin
        total += error_count[i][code];
        total_sum += error_sum[i][code];
      end
      if (total == 0) begin
        fail($sformatf("input %0d: no hits measured", i));
        continue;
      end
      mean = total_sum / real'(total);
      inl_max = 0.0;
      for (int code = 0; code <= TAPS; code++) begin
        if (error_count[i][code] >= MIN_CODE_HITS) begin
          inl = (error_sum[i][code] / real'(error_count[i][code]) - mean) * UNIT_PS;
          if (inl < 0.0) begin
            inl = -inl;
          end
          if (inl > inl_max) begin
            inl_max = inl;
          end
        end
      end
      rms   = $sqrt(error_square[i] / real'(total)) * UNIT_PS;
      bound = line[i].quantization_rms() / 65536.0 * UNIT_PS;
      $display(
          "FIGURE input=%0d hits=%0d mean_ps=%0.3f inl_max_ps=%0.3f rms_ps=%0.3f bound_ps=%0.3f",
          i, total, mean * UNIT_PS, inl_max, rms, bound);
      if (inl_max > worst_inl) begin
        worst_inl = inl_max;
      end
      if (rms - bound > worst_excess) begin
        worst_excess = rms - bound;
        worst_rms = rms;
        worst_bound = bound;
      end
    end
    $display("FIGURE inl_max_ps=%0.3f rms_ps=%0.3f bound_ps=%0.3f", worst_inl, worst_rms,
             worst_bound);
    if (enforce) begin
      require(worst_inl <= INL_LIMIT_PS, $sformatf(
              "INL %0.3f ps above %0.1f ps", worst_inl, INL_LIMIT_PS));
      require(worst_excess <= RMS_MARGIN_PS, $sformatf(
              "RMS %0.3f ps more than %0.1f ps above the bound %0.3f ps",
              worst_rms,
              RMS_MARGIN_PS,
              worst_bound
              ));
    end
  endfunction

  // Lines, histograms and the built tables, for the reference model's check
  task automatic dump_tables(input logic [NUM_INPUTS-1:0] mask);
    int fd;
    bit error;
    int unsigned rdata;
    fd = $fopen({dump_dir, "/tables.txt"}, "w");
    if (fd == 0) begin
      $fatal(1, "cannot write %s/tables.txt", dump_dir);
    end
    for (int i = 0; i < NUM_INPUTS; i++) begin
      if (!mask[i]) begin
        continue;
      end
      $fwrite(fd, "input %0d hits_log2 %0d\n", i, unit_log2[i]);
      $fwrite(fd, "taps");
      for (int k = 0; k < TAPS; k++) begin
        $fwrite(fd, " %0d", line[i].tap_end[k]);
      end
      $fwrite(fd, "\nhist");
      for (int addr = 0; addr < TABLE_DEPTH; addr++) begin
        $fwrite(fd, " %0d", hist_model[i][addr]);
      end
      $fwrite(fd, "\ntable");
      for (int addr = 0; addr < TABLE_DEPTH; addr++) begin
        window_access(1'b0, i, built_bank[i], addr, 0, error, rdata);
        require(!error, $sformatf("input %0d: built table read refused", i));
        $fwrite(fd, " %0d", rdata);
      end
      $fwrite(fd, "\n");
    end
    $fclose(fd);
  endtask

  // A run on all ten inputs at the two-cycle floor, then SWAP and the
  // accuracy of the new tables on fresh hits
  task automatic test_calibrate(input bit enforce, input bit bubbles);
    int hits_log2;
    longint measure;
    if (!$value$plusargs("hits_log2=%d", hits_log2)) begin
      hits_log2 = 14;
    end
    if (!$value$plusargs("measure=%d", measure)) begin
      measure = 100000;
    end
    ctl.ch_en = '1;
    ctl.dead_time = 2;
    ctl.skew = '0;
    start();
    bubbles_on = bubbles;
    floor_on   = 1'b1;
    traffic_on = 1'b1;
    cal_start('1, hits_log2);
    require(ctl.cal_busy === 1'b1, "BUSY not set by START");
    wait_done((64'd4 << hits_log2) + 2000);
    require(done_pulses == 1, $sformatf("%0d done pulses", done_pulses));
    check_spans('1, bubbles_on);
    check_built_tables('1);
    if (dump_dir != "") begin
      dump_tables('1);
    end
    swap();

    // Fresh hits below the floor rate, so few meet the dead time
    floor_on = 1'b0;
    for (int i = 0; i < NUM_INPUTS; i++) begin
      rate_permille[i] = 250;
    end
    cycle(TOTAL_LATENCY + 4);
    clear_errors();
    accuracy_on = 1'b1;
    cycle(int'(measure));
    drain();
    accuracy_on = 1'b0;
    report_accuracy(enforce);
  endtask

  // SWAP at random under full load through runs, with builds on the inputs
  // staggered by their rates
  task automatic test_cal_swap();
    ctl.ch_en = '1;
    ctl.dead_time = 2;
    random_skews();
    start();
    bubbles_on = 1'b1;
    traffic_on = 1'b1;
    for (int run = 0; run < 3; run++) begin
      for (int i = 0; i < NUM_INPUTS; i++) begin
        rate_permille[i] = $urandom_range(1000, 400);
      end
      cal_start((run == 0) ? '1 : NUM_INPUTS'($urandom()), 10);
      while (ctl.cal_done !== 1'b1) begin
        cycle($urandom_range(40, 3));
        swap();
      end
      cycle($urandom_range(40, 3));
      check_built_tables(run_mask_model);
    end
    drain();
    require(swaps_deferred > 5, $sformatf("only %0d swaps deferred", swaps_deferred));
    require(done_pulses == 3, $sformatf("%0d done pulses", done_pulses));
  endtask

  // START while busy, in the clear, the count and a build, with HITS_LOG2
  // out of range, an empty mask, START right after reset and a reset mid-run
  task automatic test_cal_restart();
    ctl.ch_en = '1;
    ctl.dead_time = 2;
    random_skews();
    start();
    bubbles_on = 1'b1;
    floor_on   = 1'b1;
    traffic_on = 1'b1;
    cal_start('1, 12);
    cycle(100);
    cal_start('1, 12);
    cycle(CLEAR_CYCLES + 3000);
    cal_start(10'h0F3, 3);
    wait_building(0, 100);
    cycle(20);
    cal_start(10'h3AC, 9);
    require(any_building(), "no build in progress at the restart");
    wait_done(20000);
    check_built_tables(10'h3AC);
    require(done_pulses == 1, $sformatf("%0d done pulses", done_pulses));

    // Empty mask, done at once
    cal_start('0, 8);
    cycle(3);
    require(ctl.cal_done === 1'b1, "a run with no input did not finish");

    // Reset in the middle of a count, then START in the first cycle after it
    cal_start(10'h355, 8);
    cycle(CLEAR_CYCLES + 200);
    reset_dut(2);
    cal_start(10'h0AA, 0);
    wait_done(20000);
    check_built_tables(10'h0AA);
    require(done_pulses == 3, $sformatf("%0d done pulses", done_pulses));
  endtask

  // Table-window accesses while builds write the shadow banks
  task automatic test_cal_window();
    int other;
    ctl.ch_en = '1;
    ctl.dead_time = 2;
    ctl.skew = '0;
    start();
    floor_on   = 1'b1;
    traffic_on = 1'b1;

    // The pilots start late, so they still count while the others build
    cal_start(10'h0FF, 9);
    cycle(2000);
    cal_start('1, 9);
    for (int i = 0; i < NUM_DATA_INPUTS; i++) begin
      rate_permille[i] = 1000;
    end
    wait_building(3, 60);
    other = -1;
    for (int i = 0; i < NUM_INPUTS; i++) begin
      if (unit_state[i] == UNIT_COUNT || unit_state[i] == UNIT_CLEAR) begin
        other = i;
      end
    end
    table_write(3, !model_bank[3], 10, 100);
    table_read(3, !model_bank[3], 11);
    table_read(3, model_bank[3], 12);
    table_write(3, model_bank[3], 13, 100);
    if (other >= 0) begin
      table_write(other, !model_bank[other], 5, 1234);
      table_read(other, !model_bank[other], 5);
    end
    wait_building(5, 2);
    for (int addr = 0; addr < 20; addr++) begin
      table_write(5, !model_bank[5], addr, addr);
    end
    wait_done(20000);
    check_built_tables('1);
    require(window_refusals >= 24, $sformatf("%0d refusals", window_refusals));
  endtask

  // Background passes after a run: automatic swaps, a hold for SWAP, START
  // during a pass and BG_EN cleared during a pass
  task automatic test_cal_background();
    longint bound;
    ctl.ch_en = '1;
    ctl.dead_time = 2;
    random_skews();
    start();
    bubbles_on = 1'b1;
    traffic_on = 1'b1;
    for (int i = 0; i < NUM_INPUTS; i++) begin
      rate_permille[i] = 300;
    end
    cal_start('1, 8);
    wait_done(20000);
    check_built_tables('1);
    swap();

    // Automatic swaps
    background_permille = 800;
    background_on = 1'b1;
    ctl.cal_auto_swap = 1'b1;
    ctl.cal_bg_enable = 1'b1;
    bound = cycle_count + 40000;
    while (auto_swaps < 3 && cycle_count < bound) begin
      cycle();
    end
    require(auto_swaps == 3, $sformatf("%0d automatic swaps", auto_swaps));

    // Without AUTO_SWAP the built tables wait for SWAP
    ctl.cal_auto_swap = 1'b0;
    while (cal_state_model != CAL_HOLD && cycle_count < bound) begin
      cycle();
    end
    require(cal_state_model == CAL_HOLD, "background pass never held for SWAP");
    cycle(500);
    require(cal_state_model == CAL_HOLD, "background pass left the hold without SWAP");
    require(auto_swaps == 3, "automatic swap without AUTO_SWAP");
    swap();
    cycle(CLEAR_CYCLES + 400);

    // START during a pass, then background on its own mask
    cal_start(10'h30F, 8);
    cycle(CLEAR_CYCLES + 100);
    ctl.cal_bg_enable = 1'b0;
    wait_done(20000);
    check_built_tables(10'h30F);
    ctl.cal_auto_swap = 1'b1;
    ctl.cal_bg_enable = 1'b1;
    while (auto_swaps < 5 && cycle_count < bound + 40000) begin
      cycle();
    end
    require(auto_swaps == 5, $sformatf("%0d automatic swaps", auto_swaps));

    // BG_EN cleared in mid-pass
    cycle(CLEAR_CYCLES + 100);
    ctl.cal_bg_enable = 1'b0;
    while (any_building()) begin
      cycle();
    end
    cycle(300);
    require(cal_state_model == CAL_IDLE, "background did not stop");
    for (int i = 0; i < NUM_INPUTS; i++) begin
      require(unit_state[i] == UNIT_IDLE || unit_state[i] == UNIT_BUILT, $sformatf(
              "input %0d still counts", i));
    end
    check_built_tables(10'h00F);
    background_on = 1'b0;
    require(background_skipped > 0, "no background sample was skipped");
    $display("background: %0d samples counted, %0d skipped, %0d swaps deferred",
             background_counted, background_skipped, swaps_deferred);
  endtask

  task automatic test_random();
    int rounds;
    int length;
    int unsigned choice;
    if (!$value$plusargs("rounds=%d", rounds)) begin
      rounds = 6;
    end
    junk_on = 1'b1;
    bubbles_on = 1'b1;
    for (int round = 0; round < rounds; round++) begin
      // Registers change only while the block is in reset
      rst_n = 1'b0;
      ctl.run = $urandom_range(1, 0);
      ctl.ch_en = NUM_INPUTS'($urandom());
      ctl.dead_time = DEAD_TIME_W'($urandom_range(12, 0));
      random_skews();
      for (int i = 0; i < NUM_INPUTS; i++) begin
        rate_permille[i] = $urandom_range(700, 0);
      end
      reset_dut($urandom_range(4, 1));

      // An access in the first cycle after reset
      traffic_on = 1'b1;
      choice = $urandom_range(3, 0);
      case (choice)
        0: random_window_access();
        1: preload(coarse_t'({$urandom(), $urandom()}));
        2: swap();
        default: ;
      endcase

      length = $urandom_range(4000, 1500);
      for (int step = 0; step < length; step++) begin
        choice = $urandom_range(999, 0);
        if (choice < 10) begin
          ctl.ch_en[$urandom_range(NUM_INPUTS-1, 0)] ^= 1'b1;
        end else if (choice < 13) begin
          swap();
        end else if (choice < 23) begin
          random_window_access();
        end else if (choice < 25) begin
          preload(coarse_t'({$urandom(), $urandom()}));
        end else if (choice < 27) begin
          ctl.run = !ctl.run;
        end else if (choice < 29) begin
          ctl.ch_en = '0;
        end else if (choice < 31) begin
          ctl.ch_en = '1;
        end else if (choice < 33) begin
          cal_start(NUM_INPUTS'($urandom()), $urandom_range(10, 0));
        end
        cycle();
      end
    end
    drain();
    require(events_checked > 300 * rounds, $sformatf("only %0d events", events_checked));
    require(drops_checked > 0, "no dead-time drop");
    require(window_accesses > 8 * rounds, "too few table accesses");
  endtask

  initial begin
    rst_n = 1'b0;
    hit = '0;
    therm = '0;
    ctl.run = 1'b0;
    ctl.ch_en = '0;
    ctl.preload = '0;
    ctl.preload_load = 1'b0;
    ctl.skew = '0;
    ctl.dead_time = 8;
    ctl.cal_start = 1'b0;
    ctl.cal_swap = 1'b0;
    ctl.cal_auto_swap = 1'b0;
    ctl.cal_bg_enable = 1'b0;
    ctl.cal_mask = '1;
    ctl.cal_hits_log2 = 5'd20;
    ctl.table_request = 1'b0;
    ctl.table_write = 1'b0;
    ctl.table_input = '0;
    ctl.table_bank = 1'b0;
    ctl.table_addr = '0;
    ctl.table_wdata = '0;
    bg.valid = '0;
    bg.input_id = '0;
    bg.code = '0;
    for (int i = 0; i < NUM_INPUTS; i++) begin
      line[i] = new();
      line[i].build();
      rate_permille[i] = 0;
      planned[i] = 1'b0;
      floor_phase[i] = i[0];
    end
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "random";
    end
    if (!$value$plusargs("max_cycles=%d", max_cycles)) begin
      max_cycles = 1_000_000;
    end
    if (!$value$plusargs("dir=%s", dump_dir)) begin
      dump_dir = "";
    end

    case (test_name)
      "all_equal": test_all_equal();
      "edge_past_end": test_edge_past_end();
      "floor": test_floor();
      "dead_time": test_dead_time();
      "preload_wrap": test_preload_wrap();
      "preload_refused": test_preload_refused();
      "swap_load": test_swap_load();
      "window_errors": test_window_errors();
      "calibrate": test_calibrate(1'b0, 1'b1);
      "accuracy": test_calibrate(1'b1, 1'b0);
      "table_model": test_calibrate(1'b0, 1'b0);
      "cal_swap": test_cal_swap();
      "cal_restart": test_cal_restart();
      "cal_window": test_cal_window();
      "cal_background": test_cal_background();
      "random": test_random();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    drain();
    $display("%s: %0d events, %0d dead-time drops, %0d table accesses (%0d refused), %0d cycles",
             test_name, events_checked, drops_checked, window_accesses, window_refusals,
             cycle_count);
    $display("%s: %0d calibration runs done, %0d swaps deferred", test_name, done_pulses,
             swaps_deferred);
    if (errors != 0) begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
