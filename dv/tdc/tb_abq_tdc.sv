// Time base, nine front ends and the calibration lookup, wired as at the top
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
  longint all_nine_cycles;
  longint count_wraps;
  longint bank_events[2];
  longint borrow_events[MAX_BORROW+1];

  // Stimulus
  bit traffic_on;
  bit floor_on;
  bit bubbles_on;
  bit junk_on;
  int unsigned rate_permille[NUM_INPUTS];
  bit floor_phase[NUM_INPUTS];
  bit planned[NUM_INPUTS];
  logic [TAPS-1:0] planned_therm[NUM_INPUTS];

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
  expect_t expect_q[NUM_INPUTS][$];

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
        therm[i] = strobe ? line[i].snapshot(line[i].random_elapsed(), bubbles_on) :
            idle_snapshot();
      end
    end
  endfunction

  always begin
    @(posedge clk);
    #2;
    apply_hits();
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

  function automatic void lookup(input int i, input coarse_t coarse, input logic [CODE_W-1:0] code);
    expect_t item;
    int unsigned dead_cycles;
    time_t distance;
    coarse_t borrow;
    item.due = cycle_count + LOOKUP_LATENCY;
    item.code = code;
    item.coarse = coarse;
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
      if (log_on) begin
        seen_q[i].push_back('{item.accepted, timed.timed[i].time_stamp, timed.timed[i].gap,
                            timed.timed[i].bank});
      end
    end

    // Nine inputs in one cycle with equal codes
    if (check_all_equal && timed.valid === '1) begin
      all_nine_cycles++;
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
    if (ctl.cal_busy !== 1'b0 || ctl.cal_done !== 1'b0 || ctl.cal_done_pulse !== 1'b0
        || ctl.span_taps !== '0) begin
      fail("calibration-run status is not tied off");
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
          lookup(i, count_hist[port_slot], code_hist[port_slot][i]);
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
      if (ctl.cal_swap) begin
        model_bank = ~model_bank;
      end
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

  task automatic window_access(input bit write, input int unsigned input_index, input bit bank,
                               input int unsigned addr, input int unsigned wdata, output bit error,
                               output int unsigned rdata);
    bit ready_at_request;
    bit expect_error;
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
    waited = 1;
    while (ctl.table_ack !== 1'b1) begin
      cycle();
      waited++;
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
    require(all_nine_cycles == 120, $sformatf("%0d cycles with all nine events", all_nine_cycles));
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
    ctl.ch_en = 9'h001;
    cycle(TAKE_DELAY + 1);
    hit_code(9'h001, code);
    cycle(65534 - 1);
    hit_code(9'h001, code);
    cycle(65535 - 1);
    hit_code(9'h001, code);
    cycle(65536 - 1);
    hit_code(9'h001, code);
    cycle(65535 - 1);
    hit_code(9'h001, code + 1);
    cycle(70000 - 1);
    hit_code(9'h001, code);

    // First hit after the input is enabled again
    cycle(2);
    ctl.ch_en = '0;
    cycle();
    ctl.ch_en = 9'h001;
    cycle(TAKE_DELAY);
    hit_code(9'h001, code);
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
    ctl.ch_en = 9'h008;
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

    case (test_name)
      "all_equal": test_all_equal();
      "edge_past_end": test_edge_past_end();
      "floor": test_floor();
      "dead_time": test_dead_time();
      "preload_wrap": test_preload_wrap();
      "preload_refused": test_preload_refused();
      "swap_load": test_swap_load();
      "window_errors": test_window_errors();
      "random": test_random();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    drain();
    $display("%s: %0d events, %0d dead-time drops, %0d table accesses (%0d refused), %0d cycles",
             test_name, events_checked, drops_checked, window_accesses, window_refusals,
             cycle_count);
    if (errors != 0) begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
