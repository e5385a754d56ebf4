// Skew changes under traffic: front ends, calibration, merge and the TDC registers
module tb_abq_tdc_skew;
  import abq_pkg::*;

  localparam int unsigned MERGE_DEPTH = 16;
  localparam int unsigned WATCHDOG_CYCLES = 200_000;
  localparam int unsigned TARGET = 3;
  localparam int unsigned SECOND_TARGET = 6;
  // Hits of one input are at least this many cycles apart, so that the
  // dead-time mask at its floor accepts every taken hit
  localparam int unsigned MIN_SPACING = 3;
  localparam int unsigned DRAIN_LIMIT = 400;
  localparam logic [DEAD_TIME_W-1:0] DEAD_TIME_SET = 8'd2;

  logic clk = 1'b0;
  logic rst_n;

  always #1302ps clk = !clk;

  // Design under test
  logic [NUM_INPUTS-1:0][TAPS-1:0] therm;
  logic [NUM_INPUTS-1:0] hit;
  coarse_t count;

  abq_tdc_ctl_if ctl ();
  abq_raw_event_if raw[NUM_INPUTS] ();
  abq_timed_event_if timed ();
  abq_bg_sample_if bg ();
  abq_lane_if lanes ();
  abq_merge_ctl_if merge_ctl ();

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

  abq_tdc_cal u_cal (
      .clk  (clk),
      .rst_n(rst_n),
      .raw  (raw),
      .count(count),
      .ctl  (ctl),
      .bg   (bg),
      .timed(timed)
  );

  abq_merge #(
      .DEPTH (MERGE_DEPTH),
      .INPUTS(NUM_INPUTS)
  ) u_merge (
      .clk  (clk),
      .rst_n(rst_n),
      .timed(timed),
      .lanes(lanes),
      .ctl  (merge_ctl)
  );

  // Register bank, driven as the APB completer drives it: decode in the
  // setup cycle, commit at the end of the access cycle unless refused
  logic [APB_ADDR_W-1:0] reg_addr;
  logic reg_write;
  logic [APB_DATA_W-1:0] reg_wdata;
  logic read_sample;
  logic write_commit;
  logic [APB_DATA_W-1:0] reg_rdata;
  logic reg_hit;
  logic reg_error;
  logic table_hit;
  logic table_done;
  logic table_error;
  logic [TABLE_W-1:0] table_rdata;

  abq_csr_tdc u_regs (
      .clk         (clk),
      .rst_n       (rst_n),
      .addr        (reg_addr),
      .write       (reg_write),
      .wdata       (reg_wdata),
      .wmask       ('1),
      .read_sample (read_sample),
      .write_commit(write_commit),
      .rdata       (reg_rdata),
      .hit         (reg_hit),
      .error       (reg_error),
      .table_hit   (table_hit),
      .table_start (1'b0),
      .table_done  (table_done),
      .table_error (table_error),
      .table_rdata (table_rdata),
      .run         (1'b0),
      .tdc         (ctl),
      .merge       (merge_ctl)
  );

  logic [NUM_INPUTS-1:0] raw_valid;
  raw_event_t [NUM_INPUTS-1:0] raw_hit;

  for (genvar i = 0; i < NUM_INPUTS; i++) begin : g_raw
    assign raw_valid[i] = raw[i].valid;
    assign raw_hit[i]   = raw[i].hit;
  end

  assign bg.valid = '0;
  assign bg.input_id = '0;
  assign bg.code = '0;

  // Test state
  string test_name;
  int unsigned errors = 0;
  int unsigned cycle = 0;
  int unsigned events_out = 0;
  int unsigned overflows = 0;
  int unsigned refused_busy = 0;
  int unsigned refused_draining = 0;
  int unsigned taken = 0;
  int unsigned expected_taken;

  // Traffic
  logic [NUM_INPUTS-1:0] traffic_on;
  logic lanes_free;
  int unsigned wait_left[NUM_INPUTS];
  int unsigned extra_spacing[NUM_INPUTS];

  // Expected events: raw hits one cycle after raw.valid, when the lookup
  // reads the skew, then the merge arrivals of each input in order
  typedef struct {
    time_t time_stamp;
    logic [CODE_W-1:0] code;
  } expect_t;

  logic [NUM_INPUTS-1:0] raw_seen;
  logic [1:0][NUM_INPUTS-1:0] enable_history;
  raw_event_t raw_held[NUM_INPUTS];
  expect_t lookup_queue[NUM_INPUTS][$];
  expect_t merge_queue[NUM_INPUTS][$];

  // Directed strobes and the last hit of each input
  int unsigned raw_count[NUM_INPUTS];
  logic [NUM_INPUTS-1:0] strobe_request;
  logic [CODE_W-1:0] strobe_code;
  raw_event_t last_raw[NUM_INPUTS];

  // Output history
  logic have_out;
  time_t last_out_time;
  int unsigned last_out_input;
  logic input_have_out[NUM_INPUTS];
  time_t input_last_out[NUM_INPUTS];

  function automatic int unsigned linear_entry(input logic [CODE_W-1:0] code);
    int unsigned address;
    address = (code == 0) ? 0 : code - 1;
    return ((2 * address + 1) * 2731) >> 8;
  endfunction

  function automatic logic earlier(input time_t a, input time_t b);
    time_t difference;
    difference = a - b;
    return difference[TIME_W-1];
  endfunction

  function automatic logic goes_before(input time_t a_time, input int unsigned a_input,
                                       input time_t b_time, input int unsigned b_input);
    return earlier(a_time, b_time) || (a_time == b_time && a_input < b_input);
  endfunction

  function automatic int signed skew_value(input int unsigned input_index);
    return int'($signed(ctl.skew[input_index]));
  endfunction

  // Delay-line stimulus, changed on the falling edge
  always @(negedge clk) begin
    for (int i = 0; i < NUM_INPUTS; i++) begin
      logic [CODE_W-1:0] code;
      hit[i]   = 1'b0;
      therm[i] = '0;
      if (strobe_request[i]) begin
        hit[i] = 1'b1;
        therm[i] = (TAPS'(1) << strobe_code) - 1'b1;
        strobe_request[i] = 1'b0;
      end else if (wait_left[i] != 0) begin
        wait_left[i]--;
      end else if (traffic_on[i]) begin
        code = CODE_W'($urandom_range(1, TAPS));
        hit[i] = 1'b1;
        therm[i] = (TAPS'(1) << code) - 1'b1;
        wait_left[i] = MIN_SPACING - 1 + $urandom_range(0, extra_spacing[i]);
      end
    end
    lanes.ready = lanes_free || $urandom_range(0, 99) >= 5;
  end

  // Checks at every rising edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: test ran past %0d cycles", WATCHDOG_CYCLES);

    if (!rst_n) begin
      raw_seen = '0;
      have_out = 1'b0;
      for (int i = 0; i < NUM_INPUTS; i++) begin
        lookup_queue[i].delete();
        merge_queue[i].delete();
        input_have_out[i] = 1'b0;
      end
    end else begin
      // Lane events: per input in arrival order, and globally in time order
      for (int lane = 0; lane < LANES; lane++) begin
        if (lanes.valid[lane]) begin
          int unsigned input_index;
          time_t stamp;
          input_index = lanes.lane[lane].input_id;
          stamp = lanes.lane[lane].time_stamp;
          events_out++;
          if (merge_queue[input_index].size() == 0) begin
            $error("cycle %0d: lane %0d has input %0d at %h, none expected", cycle, lane,
                   input_index, stamp);
            errors++;
          end else begin
            expect_t expected;
            expected = merge_queue[input_index].pop_front();
            if (stamp != expected.time_stamp || lanes.lane[lane].code != expected.code) begin
              $error("cycle %0d: input %0d left at %h code %0d, expected %h code %0d", cycle,
                     input_index, stamp, lanes.lane[lane].code, expected.time_stamp, expected.code);
              errors++;
            end
          end
          if (input_have_out[input_index] && !earlier(input_last_out[input_index], stamp)) begin
            $error("cycle %0d: input %0d left at %h after its own event at %h", cycle, input_index,
                   stamp, input_last_out[input_index]);
            errors++;
          end
          if (have_out && !goes_before(last_out_time, last_out_input, stamp, input_index)) begin
            $error("cycle %0d: input %0d at %h left after input %0d at %h", cycle, input_index,
                   stamp, last_out_input, last_out_time);
            errors++;
          end
          input_have_out[input_index] = 1'b1;
          input_last_out[input_index] = stamp;
          have_out = 1'b1;
          last_out_time = stamp;
          last_out_input = input_index;
        end
      end

      for (int i = 0; i < NUM_INPUTS; i++) begin
        // Overflow drops the arrival of the previous cycle
        if (merge_ctl.overflow[i]) begin
          overflows++;
          if (merge_queue[i].size() == 0) begin
            $error("cycle %0d: overflow on input %0d with nothing expected", cycle, i);
            errors++;
          end else begin
            void'(merge_queue[i].pop_back());
          end
        end

        // Merge arrivals
        if (timed.valid[i]) begin
          if (lookup_queue[i].size() == 0) begin
            $error("cycle %0d: input %0d timed an event it never took", cycle, i);
            errors++;
          end else begin
            expect_t expected;
            expected = lookup_queue[i].pop_front();
            if (timed.timed[i].time_stamp != expected.time_stamp) begin
              $error("cycle %0d: input %0d timed %h, expected %h", cycle, i,
                     timed.timed[i].time_stamp, expected.time_stamp);
              errors++;
            end
            merge_queue[i].push_back(expected);
          end
        end
        if (ctl.dead_time_drop[i]) begin
          $error("cycle %0d: input %0d dropped a hit by dead time", cycle, i);
          errors++;
        end

        // The lookup adds the skew one cycle after raw.valid
        if (raw_seen[i]) begin
          expect_t expected;
          expected.time_stamp = {raw_held[i].coarse, {FINE_W{1'b0}}} -
              time_t'(linear_entry(raw_held[i].code)) + time_t'(skew_value(i));
          expected.code = raw_held[i].code;
          lookup_queue[i].push_back(expected);
        end
        raw_seen[i] = raw_valid[i];
        raw_held[i] = raw_hit[i];
        if (raw_valid[i]) begin
          last_raw[i] = raw_hit[i];
          raw_count[i]++;
        end
        if (raw_valid[i] && !enable_history[1][i]) begin
          $error("cycle %0d: input %0d took a hit while disabled", cycle, i);
          errors++;
        end
      end
      enable_history[1] = enable_history[0];
      enable_history[0] = ctl.ch_en;
    end
  end

  // Register access. An access returns at the falling edge after its
  // access cycle, and access_now starts its setup phase right there.
  task automatic access (input logic [APB_ADDR_W-1:0] addr, input bit write,
                         input logic [APB_DATA_W-1:0] wdata, output logic [APB_DATA_W-1:0] rdata,
                         output logic error);
    @(negedge clk);
    access_now(addr, write, wdata, rdata, error);
  endtask

  task automatic access_now(input logic [APB_ADDR_W-1:0] addr, input bit write,
                            input logic [APB_DATA_W-1:0] wdata,
                            output logic [APB_DATA_W-1:0] rdata, output logic error);
    reg_addr = addr;
    reg_write = write;
    reg_wdata = wdata;
    read_sample = !write;
    @(posedge clk);
    rdata = reg_rdata;
    error = reg_error || !reg_hit;
    @(negedge clk);
    read_sample  = 1'b0;
    write_commit = write && !error;
    @(posedge clk);
    @(negedge clk);
    write_commit = 1'b0;
    reg_write = 1'b0;
  endtask

  task automatic write_expect(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] wdata,
                              input logic expect_error, input string what);
    logic [APB_DATA_W-1:0] unused;
    logic error;
    access (addr, 1'b1, wdata, unused, error);
    if (error !== expect_error) begin
      $error("cycle %0d: %s: write of %h to %h got error %b, expected %b", cycle, what, wdata,
             addr, error, expect_error);
      errors++;
    end
  endtask

  function automatic logic [APB_ADDR_W-1:0] skew_addr(input int unsigned input_index);
    return REG_SKEW0 + APB_ADDR_W'(4 * input_index);
  endfunction

  task automatic read_skew(input int unsigned input_index, output int signed value);
    logic [APB_DATA_W-1:0] rdata;
    logic error;
    access (skew_addr(input_index), 1'b0, '0, rdata, error);
    value = $signed(rdata);
  endtask

  task automatic read_idle(output logic [NUM_INPUTS-1:0] idle);
    logic [APB_DATA_W-1:0] rdata;
    logic error;
    access (REG_CH_STAT, 1'b0, '0, rdata, error);
    if (error) begin
      $error("cycle %0d: CH_STAT read refused", cycle);
      errors++;
    end
    idle = rdata[NUM_INPUTS-1:0];
  endtask

  task automatic set_enables(input logic [NUM_INPUTS-1:0] enables);
    write_expect(REG_CH_EN, APB_DATA_W'(enables), 1'b0, "CH_EN");
  endtask

  // A SKEW write to a busy input must be refused and leave the skew alone
  task automatic expect_refused(input int unsigned input_index, input int signed value,
                                input string why);
    int signed old_value;
    int signed after;
    read_skew(input_index, old_value);
    write_expect(skew_addr(input_index), APB_DATA_W'(value), 1'b1, why);
    read_skew(input_index, after);
    if (after != old_value) begin
      $error("cycle %0d: refused SKEW%0d write changed it from %0d to %0d", cycle, input_index,
             old_value, after);
      errors++;
    end
  endtask

  // Disable, poll for idle with refused writes on the way, write, re-enable
  task automatic change_skew(input int unsigned input_index, input int signed value);
    logic [NUM_INPUTS-1:0] enables;
    logic [NUM_INPUTS-1:0] idle;
    int signed after;
    int unsigned polls = 0;

    read_idle(idle);
    if (idle[input_index]) begin
      $error("cycle %0d: input %0d reads idle under full traffic", cycle, input_index);
      errors++;
    end
    repeat (4) begin
      expect_refused(input_index, value, "enabled and busy");
      refused_busy++;
      repeat ($urandom_range(0, 7)) @(posedge clk);
    end

    enables = ctl.ch_en;
    enables[input_index] = 1'b0;
    set_enables(enables);
    expect_refused(input_index, value, "disabled, not drained");
    refused_draining++;

    do begin
      read_idle(idle);
      polls++;
      if (polls > DRAIN_LIMIT) begin
        $fatal(1, "input %0d never reads idle after it was disabled", input_index);
      end
    end while (!idle[input_index]);

    write_expect(skew_addr(input_index), APB_DATA_W'(value), 1'b0, "disabled and drained");
    read_skew(input_index, after);
    if (after != value) begin
      $error("cycle %0d: SKEW%0d reads %0d after a taken write of %0d", cycle, input_index, after,
             value);
      errors++;
    end else begin
      taken++;
    end

    enables[input_index] = 1'b1;
    set_enables(enables);
    $display("cycle %0d: input %0d skew %0d taken after %0d polls", cycle, input_index, value,
             polls);
  endtask

  task automatic run_cycles(input int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic test_skew_change();
    // Quiet inputs take skews while enabled
    for (int i = 0; i < NUM_INPUTS; i++) begin
      int signed value;
      value = (i == TARGET) ? 8191 : $urandom_range(0, 16383) - 8192;
      write_expect(skew_addr(i), APB_DATA_W'(value), 1'b0, "idle at start");
    end
    write_expect(REG_DEAD_TIME, APB_DATA_W'(DEAD_TIME_SET), 1'b0, "DEAD_TIME");

    // Every input busy, the targets at the full rate the spacing allows
    for (int i = 0; i < NUM_INPUTS; i++) begin
      extra_spacing[i] = (i == TARGET || i == SECOND_TARGET) ? 0 : 6;
    end
    traffic_on = '1;
    run_cycles(2000);

    // Lower by the whole register range, raise, lower again
    change_skew(TARGET, -8192);
    run_cycles(1500);
    change_skew(SECOND_TARGET, 8191);
    run_cycles(1000);
    change_skew(SECOND_TARGET, -8192);
    run_cycles(1000);
    change_skew(TARGET, 0);
    run_cycles(1000);

    // Drain
    traffic_on = '0;
    run_cycles(200);
  endtask

  // One strobe on an idle, enabled input at port cycle p, then a SKEW write
  // or a CH_STAT read whose setup phase is in p + offset. Hits taken from the
  // cycle before the setup phase on count, so offsets up to 3 see IDLE set.
  localparam int unsigned EDGE_INPUT = 2;
  localparam int signed EDGE_OLD_SKEW = 1000;
  localparam int signed EDGE_NEW_SKEW = -7000;
  localparam int unsigned EDGE_LAST_IDLE = 3;
  localparam int unsigned EDGE_OFFSETS = 6;

  task automatic wait_idle(input int unsigned input_index);
    logic [NUM_INPUTS-1:0] idle;
    int unsigned polls = 0;
    do begin
      read_idle(idle);
      polls++;
      if (polls > DRAIN_LIMIT) $fatal(1, "input %0d never reads idle", input_index);
    end while (!idle[input_index]);
  endtask

  task automatic strobe_code_then(input logic [CODE_W-1:0] code, input int unsigned offset,
                                  input bit write, input int signed value, output logic error,
                                  output logic [APB_DATA_W-1:0] rdata);
    strobe_code = code;
    strobe_request[EDGE_INPUT] = 1'b1;
    @(negedge clk);
    repeat (offset - 1) @(negedge clk);
    access (write ? skew_addr(EDGE_INPUT) : REG_CH_STAT, write, APB_DATA_W'(value), rdata, error);
  endtask

  task automatic strobe_then(input int unsigned offset, input bit write, output logic error,
                             output logic [APB_DATA_W-1:0] rdata);
    strobe_code_then(CODE_W'($urandom_range(1, TAPS)), offset, write, EDGE_NEW_SKEW, error, rdata);
  endtask

  task automatic test_skew_edge();
    write_expect(REG_DEAD_TIME, APB_DATA_W'(DEAD_TIME_SET), 1'b0, "DEAD_TIME");
    for (int unsigned offset = 1; offset <= EDGE_OFFSETS; offset++) begin
      logic error;
      logic [APB_DATA_W-1:0] rdata;
      logic expect_taken;
      int signed used_skew;
      time_t expected;

      // CH_STAT read
      wait_idle(EDGE_INPUT);
      run_cycles(4);
      strobe_then(offset, 1'b0, error, rdata);
      if (rdata[EDGE_INPUT] !== (offset <= EDGE_LAST_IDLE)) begin
        $error("CH_STAT read with setup at p + %0d: IDLE %b, expected %b", offset,
               rdata[EDGE_INPUT], offset <= EDGE_LAST_IDLE);
        errors++;
      end

      // SKEW write
      wait_idle(EDGE_INPUT);
      write_expect(skew_addr(EDGE_INPUT), APB_DATA_W'(EDGE_OLD_SKEW), 1'b0, "edge base skew");
      run_cycles(4);
      expect_taken = offset <= EDGE_LAST_IDLE;
      strobe_then(offset, 1'b1, error, rdata);
      if (error !== !expect_taken) begin
        $error("SKEW write with setup at p + %0d: error %b, expected %b", offset, error,
               !expect_taken);
        errors++;
      end
      wait_idle(EDGE_INPUT);
      used_skew = expect_taken ? EDGE_NEW_SKEW : EDGE_OLD_SKEW;
      expected = {last_raw[EDGE_INPUT].coarse, {FINE_W{1'b0}}} -
          time_t'(linear_entry(last_raw[EDGE_INPUT].code)) + time_t'(used_skew);
      if (input_last_out[EDGE_INPUT] != expected) begin
        $error("setup at p + %0d: hit left at %h, expected %h with skew %0d", offset,
               input_last_out[EDGE_INPUT], expected, used_skew);
        errors++;
      end else begin
        taken += expect_taken;
      end
      $display("setup at p + %0d: write %s", offset, error ? "refused" : "taken");
    end
  endtask

  // One event on an idle input with the lanes free leaves its merge FIFO in
  // p + 12 + floor((8192 - c + S) / 4096), and IDLE is set from the cycle
  // after, so a transfer sees it from two cycles after it leaves.
  localparam int signed RELEASE_SKEWS[6] = '{-8192, -4097, -1, 0, 2000, 8191};
  localparam int unsigned RELEASE_CODES[4] = '{1, 48, 96, 192};

  function automatic int signed release_offset(input logic [CODE_W-1:0] code,
                                               input int signed skew);
    int signed numerator;
    numerator = 8192 - int'(linear_entry(code)) + skew;
    return 12 + ((numerator >= 0) ? numerator / 4096 : -((4095 - numerator) / 4096));
  endfunction

  task automatic test_skew_release();
    write_expect(REG_DEAD_TIME, APB_DATA_W'(DEAD_TIME_SET), 1'b0, "DEAD_TIME");
    lanes_free = 1'b1;
    foreach (RELEASE_SKEWS[skew_index]) begin
      foreach (RELEASE_CODES[code_index]) begin
        int signed skew;
        logic [CODE_W-1:0] code;
        int unsigned leave_offset;
        skew = RELEASE_SKEWS[skew_index];
        code = CODE_W'(RELEASE_CODES[code_index]);
        leave_offset = release_offset(code, skew);
        wait_idle(EDGE_INPUT);
        write_expect(skew_addr(EDGE_INPUT), APB_DATA_W'(skew), 1'b0, "release base skew");
        taken++;
        expected_taken++;

        // The last setup that sees the event, then the first that does not
        for (int unsigned late = 0; late < 2; late++) begin
          for (int write = 0; write < 2; write++) begin
            logic error;
            logic [APB_DATA_W-1:0] rdata;
            wait_idle(EDGE_INPUT);
            run_cycles(4);
            strobe_code_then(code, leave_offset + 1 + late, write != 0, skew, error, rdata);
            if (write == 0 && rdata[EDGE_INPUT] !== 1'(late)) begin
              $error("code %0d skew %0d: CH_STAT with setup at p + %0d reads IDLE %b, expected %b",
                     code, skew, leave_offset + 1 + late, rdata[EDGE_INPUT], late);
              errors++;
            end
            if (write != 0 && error !== !late) begin
              $error("code %0d skew %0d: SKEW write with setup at p + %0d got error %b, expected %b",
                     code, skew, leave_offset + 1 + late, error, !late);
              errors++;
            end
            if (write != 0 && late != 0) begin
              taken++;
              expected_taken++;
            end
          end
        end
        $display("code %0d skew %0d: released in p + %0d", code, skew, leave_offset);
      end
    end
  endtask

  // One strobe at port cycle s + k around a CH_EN write with its setup phase
  // in s. The write applies to strobes from port cycle s on, whether it
  // clears or sets the input's bit.
  localparam int signed CH_EN_FIRST = -3;
  localparam int signed CH_EN_LAST = 3;
  localparam int unsigned CH_EN_LEAD = 4;

  // A strobe with a random code requested at a rising edge, the given
  // number of edges from now
  task automatic strobe_after_edges(input int edges);
    repeat (edges) @(posedge clk);
    strobe_code = CODE_W'($urandom_range(1, TAPS));
    strobe_request[EDGE_INPUT] = 1'b1;
  endtask

  task automatic test_ch_en_edge();
    write_expect(REG_DEAD_TIME, APB_DATA_W'(DEAD_TIME_SET), 1'b0, "DEAD_TIME");
    lanes_free = 1'b1;
    for (int clear = 0; clear < 2; clear++) begin
      for (int signed k = CH_EN_FIRST; k <= CH_EN_LAST; k++) begin
        logic [NUM_INPUTS-1:0] enables_before;
        logic [NUM_INPUTS-1:0] enables_after;
        int unsigned count_before;
        logic want_taken;
        enables_before = '1;
        enables_before[EDGE_INPUT] = (clear != 0);
        enables_after = '1;
        enables_after[EDGE_INPUT] = (clear == 0);
        set_enables(enables_before);
        wait_idle(EDGE_INPUT);
        run_cycles(4);
        count_before = raw_count[EDGE_INPUT];

        // Both processes start at one rising edge. The strobe request is
        // set at a rising edge, so the falling-edge stimulus never races it.
        @(posedge clk);
        fork
          strobe_after_edges(int'(CH_EN_LEAD) + k);
          begin
            repeat (CH_EN_LEAD) @(posedge clk);
            set_enables(enables_after);
          end
        join
        run_cycles(16);

        want_taken = (clear != 0) ? (k < 0) : (k >= 0);
        if ((raw_count[EDGE_INPUT] != count_before) !== want_taken) begin
          $error("CH_EN %s with a strobe at s + %0d: taken %b, expected %b",
                 (clear != 0) ? "clear" : "set", k, raw_count[EDGE_INPUT] != count_before,
                 want_taken);
          errors++;
        end
        $display("CH_EN %s, strobe at s + %0d: %s", (clear != 0) ? "clear" : "set", k,
                 (raw_count[EDGE_INPUT] != count_before) ? "taken" : "not taken");
      end
    end
    set_enables('1);
  endtask

  // The last strobes that a CH_EN clear lets in (s - 3 .. s - 1) against a
  // CH_STAT poll right after the write (setup in s + 2) and one a cycle
  // later. Only the later poll is sure to see every one of them.
  task automatic test_ch_en_poll();
    write_expect(REG_DEAD_TIME, APB_DATA_W'(DEAD_TIME_SET), 1'b0, "DEAD_TIME");
    lanes_free = 1'b1;
    for (int gap = 0; gap < 2; gap++) begin
      for (int signed k = -3; k <= -1; k++) begin
        logic [NUM_INPUTS-1:0] enables_off;
        logic [APB_DATA_W-1:0] rdata;
        logic error;
        logic want_idle;
        enables_off = '1;
        enables_off[EDGE_INPUT] = 1'b0;
        set_enables('1);
        wait_idle(EDGE_INPUT);
        run_cycles(4);

        @(posedge clk);
        fork
          strobe_after_edges(int'(CH_EN_LEAD) + k);
          begin
            repeat (CH_EN_LEAD) @(posedge clk);
            set_enables(enables_off);
            if (gap == 0) access_now(REG_CH_STAT, 1'b0, '0, rdata, error);
            else access (REG_CH_STAT, 1'b0, '0, rdata, error);
          end
        join

        want_idle = (gap == 0) && (k == -1);
        if (error || rdata[EDGE_INPUT] !== want_idle) begin
          $error("strobe at s + %0d, poll setup at s + %0d: IDLE %b error %b, expected IDLE %b",
                 k, 2 + gap, rdata[EDGE_INPUT], error, want_idle);
          errors++;
        end
        $display("strobe at s + %0d, poll setup at s + %0d: IDLE %b", k, 2 + gap,
                 rdata[EDGE_INPUT]);
      end
    end
    set_enables('1);
    wait_idle(EDGE_INPUT);
  endtask

  initial begin
    rst_n = 1'b0;
    lanes_free = 1'b0;
    hit = '0;
    therm = '0;
    traffic_on = '0;
    lanes.ready = 1'b1;
    reg_addr = '0;
    reg_write = 1'b0;
    reg_wdata = '0;
    read_sample = 1'b0;
    write_commit = 1'b0;
    strobe_request = '0;
    strobe_code = '0;
    for (int i = 0; i < NUM_INPUTS; i++) begin
      raw_count[i] = 0;
      wait_left[i] = $urandom_range(0, 5);
      extra_spacing[i] = 0;
    end
    if (!$value$plusargs("test=%s", test_name)) test_name = "skew_change";

    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    while (!ctl.tables_ready) @(posedge clk);

    expected_taken = (test_name == "skew_edge") ? EDGE_LAST_IDLE :
        (test_name inside {"skew_release", "ch_en_edge", "ch_en_poll"}) ? 0 : 4;
    case (test_name)
      "skew_change": test_skew_change();
      "skew_edge": test_skew_edge();
      "skew_release": test_skew_release();
      "ch_en_edge": test_ch_en_edge();
      "ch_en_poll": test_ch_en_poll();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    for (int i = 0; i < NUM_INPUTS; i++) begin
      if (lookup_queue[i].size() != 0 || merge_queue[i].size() != 0) begin
        $error("input %0d: %0d events never left", i,
               lookup_queue[i].size() + merge_queue[i].size());
        errors++;
      end
    end
    if (taken != expected_taken) begin
      $error("%0d of %0d skew changes taken", taken, expected_taken);
      errors++;
    end
    $display(
        "%s: %0d events out, %0d overflow drops, %0d busy and %0d draining writes refused, %0d taken, %0d cycles",
        test_name, events_out, overflows, refused_busy, refused_draining, taken, cycle);
    if (errors != 0) begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
