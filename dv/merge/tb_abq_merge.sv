// Unit testbench of the merge against a sorted-queue reference
module tb_abq_merge;
  import abq_pkg::*;

  localparam int unsigned DEPTH = 16;
  localparam int unsigned TICK = FINE_W;
  localparam int unsigned PERIOD_U = 1 << TICK;
  localparam int signed SKEW_LOW = SKEW_MIN;
  localparam int signed SKEW_HIGH = -SKEW_MIN - 1;
  localparam int unsigned WATCHDOG_CYCLES = 200_000;
  // Cycles from the bound passing an event to the event on a lane
  localparam int unsigned LONE_LATENCY = 3;
  localparam int unsigned BUSY_LATENCY = 64;
  // How far the watermark may trail the bound with nothing in flight
  localparam int unsigned IDLE_LAG = 6;

  logic clk = 1'b0;
  logic rst_n;

  always #1302ps clk = !clk;

  abq_timed_event_if timed ();
  abq_lane_if lanes ();
  abq_merge_ctl_if merge_ctl ();

  abq_merge #(
      .DEPTH (DEPTH),
      .INPUTS(NUM_INPUTS)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .timed(timed),
      .lanes(lanes),
      .ctl  (merge_ctl)
  );

  // Reference events
  typedef struct {
    time_t             time_stamp;
    int unsigned       input_id;
    logic [CODE_W-1:0] code;
    logic [GAP_W-1:0]  gap;
  } ref_event_t;

  function automatic logic earlier(input time_t a, input time_t b);
    time_t difference;
    difference = a - b;
    return difference[TIME_W-1];
  endfunction

  function automatic logic ref_before(input ref_event_t a, input ref_event_t b);
    return earlier(a.time_stamp, b.time_stamp) ||
        (a.time_stamp == b.time_stamp && a.input_id < b.input_id);
  endfunction

  function automatic time_t bound_of(input coarse_t capture);
    return {capture, {FINE_W{1'b0}}} + time_t'(SKEW_MIN);
  endfunction

  function automatic time_t event_time(input coarse_t coarse, input int unsigned table_value,
                                       input int signed skew);
    return {coarse, {FINE_W{1'b0}}} - time_t'(table_value) + time_t'(skew);
  endfunction

  // Test state
  string                         test_name;
  int unsigned                   errors = 0;
  int unsigned                   cycle = 0;
  int unsigned                   emitted = 0;
  int unsigned                   accepted = 0;
  int unsigned                   latency_limit = BUSY_LATENCY;
  logic                          expect_drops = 1'b0;

  ref_event_t                    pending                      [         $];
  int unsigned                   pending_since                [         $];
  int unsigned                   drops_seen                   [NUM_INPUTS];
  int unsigned                   drops_expected               [NUM_INPUTS];
  logic         [NUM_INPUTS-1:0] drop_next;
  int unsigned                   idle_cycles = 0;
  time_t                         bound_history                [         $];
  time_t                         watermark_high;
  logic                          watermark_seen = 1'b0;
  int unsigned                   load_hold = 0;

  // Driven values, changed on the falling edge
  logic         [NUM_INPUTS-1:0] drive_valid;
  timed_event_t [NUM_INPUTS-1:0] drive_event;
  coarse_t                       count;
  logic                          freeze = 1'b0;
  logic                          ready_drive;

  assign timed.valid = drive_valid;
  assign timed.timed = drive_event;
  assign timed.capture_coarse = count;
  assign lanes.ready = ready_drive;

  // Per-input generator state
  time_t      last_time      [NUM_INPUTS];
  logic       has_last       [NUM_INPUTS];
  int signed  skew           [NUM_INPUTS];
  time_t      previous_bound;

  ref_event_t last_arrival   [NUM_INPUTS];

  // Takes an event the design reported as dropped out of the reference
  function automatic void forget(input ref_event_t dropped);
    foreach (pending[index]) begin
      if (pending[index] == dropped) begin
        pending.delete(index);
        pending_since.delete(index);
        return;
      end
    end
  endfunction

  function automatic int unsigned count_pending(input int unsigned input_id);
    int unsigned total = 0;
    foreach (pending[index]) if (pending[index].input_id == input_id) total++;
    return total;
  endfunction

  // Reference check at every rising edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: test ran past %0d cycles", WATCHDOG_CYCLES);

    if (!rst_n) begin
      pending.delete();
      pending_since.delete();
      drop_next <= '0;
      watermark_seen <= 1'b0;
      idle_cycles <= 0;
    end else begin
      // Overflow pulses of the arrivals of the last cycle
      for (int input_index = 0; input_index < NUM_INPUTS; input_index++) begin
        if (merge_ctl.overflow[input_index]) drops_seen[input_index]++;
        if (merge_ctl.overflow[input_index] !== drop_next[input_index]) begin
          $error("cycle %0d: overflow[%0d] is %b, expected %b", cycle, input_index,
                 merge_ctl.overflow[input_index], drop_next[input_index]);
          errors++;
          if (merge_ctl.overflow[input_index] === 1'b1) forget(last_arrival[input_index]);
        end
      end

      // Arrivals of this cycle
      for (int input_index = 0; input_index < NUM_INPUTS; input_index++) begin
        drop_next[input_index] <= 1'b0;
        if (drive_valid[input_index]) begin
          ref_event_t arrival;
          arrival.time_stamp = drive_event[input_index].time_stamp;
          arrival.input_id = input_index;
          arrival.code = drive_event[input_index].code;
          arrival.gap = drive_event[input_index].gap;
          if (watermark_seen && earlier(arrival.time_stamp, lanes.watermark)) begin
            $error("cycle %0d: input %0d arrives at %0h, before the watermark %0h", cycle,
                   input_index, arrival.time_stamp, lanes.watermark);
            errors++;
          end
          if (expect_drops && count_pending(input_index) >= DEPTH) begin
            drop_next[input_index] <= 1'b1;
            drops_expected[input_index]++;
          end else begin
            last_arrival[input_index] = arrival;
            pending.push_back(arrival);
            pending_since.push_back(cycle);
            accepted++;
          end
        end
      end

      // Lanes of this cycle against the oldest pending events
      if (lanes.valid[1] && !lanes.valid[0]) begin
        $error("cycle %0d: lane 1 valid without lane 0", cycle);
        errors++;
      end
      for (int lane_index = 0; lane_index < LANES; lane_index++) begin
        if (lanes.valid[lane_index]) check_lane(lane_index);
      end

      check_latency();

      // Watermark
      if (watermark_seen && earlier(lanes.watermark, watermark_high)) begin
        $error("cycle %0d: watermark fell from %0h to %0h", cycle, watermark_high, lanes.watermark);
        errors++;
      end
      watermark_high <= lanes.watermark;
      watermark_seen <= 1'b1;
      idle_cycles <= (pending.size() == 0) ? idle_cycles + 1 : 0;
      if (load_hold != 0) begin
        load_hold <= load_hold - 1;
        watermark_seen <= 1'b0;
        idle_cycles <= 0;
        bound_history.delete();
      end else if (idle_cycles > IDLE_LAG && bound_history.size() > IDLE_LAG && earlier(
              lanes.watermark, bound_history[bound_history.size()-1-IDLE_LAG]
          )) begin
        $error("cycle %0d: idle watermark %0h trails the bound of %0d cycles ago (%0h)", cycle,
               lanes.watermark, IDLE_LAG, bound_history[bound_history.size()-1-IDLE_LAG]);
        errors++;
      end
    end
    bound_history.push_back(bound_of(count));
    if (bound_history.size() > 64) void'(bound_history.pop_front());
  end

  // Ready low holds the next cycle
  logic ready_last = 1'b1;
  always @(posedge clk) begin
    if (rst_n && !ready_last && (lanes.valid != '0)) begin
      $error("cycle %0d: a lane is valid in the cycle after ready was low", cycle);
      errors++;
    end
    ready_last <= ready_drive || !rst_n;
  end

  task automatic check_lane(input int lane_index);
    ref_event_t got;
    int         oldest;
    got.time_stamp = lanes.lane[lane_index].time_stamp;
    got.input_id   = int'(lanes.lane[lane_index].input_id);
    got.code       = lanes.lane[lane_index].code;
    got.gap        = lanes.lane[lane_index].gap;
    emitted++;
    if (pending.size() == 0) begin
      $error("cycle %0d: lane %0d carries input %0d at %0h, but nothing is pending", cycle,
             lane_index, got.input_id, got.time_stamp);
      errors++;
      return;
    end
    oldest = 0;
    foreach (pending[index]) if (ref_before(pending[index], pending[oldest])) oldest = index;
    if (pending[oldest] != got) begin
      $error(
          "cycle %0d: lane %0d carries input %0d at %0h code %0h gap %0h, expected input %0d at %0h code %0h gap %0h",
          cycle, lane_index, got.input_id, got.time_stamp, got.code, got.gap,
          pending[oldest].input_id, pending[oldest].time_stamp, pending[oldest].code,
          pending[oldest].gap);
      errors++;
      foreach (pending[index]) begin
        if (pending[index] == got) begin
          oldest = index;
          break;
        end
      end
      if (pending[oldest] != got) return;
    end
    pending.delete(oldest);
    pending_since.delete(oldest);
  endtask

  // An event must leave within latency_limit cycles of the bound passing it
  task automatic check_latency();
    time_t reference;
    if (bound_history.size() <= latency_limit) return;
    reference = bound_history[bound_history.size()-1-latency_limit];
    foreach (pending[index]) begin
      if (pending_since[index] + latency_limit < cycle && earlier(
              pending[index].time_stamp, reference
          )) begin
        $error("cycle %0d: input %0d at %0h is still pending %0d cycles after the bound passed it",
               cycle, pending[index].input_id, pending[index].time_stamp, latency_limit);
        errors++;
        pending_since[index] = cycle;
      end
    end
  endtask

  // Stimulus
  task automatic clear_drive();
    drive_valid = '0;
    foreach (drive_event[index]) drive_event[index] = '0;
  endtask

  task automatic next_cycle();
    @(negedge clk);
    clear_drive();
    previous_bound = bound_of(count);
    if (!freeze) count = count + 1;
  endtask

  // Puts one event on an input in the current cycle if the front end could send it
  function automatic logic offer(input int unsigned input_id, input coarse_t coarse,
                                 input int unsigned table_value, input int signed skew_value,
                                 input logic check_dead_time = 1'b1);
    time_t stamp;
    stamp = event_time(coarse, table_value, skew_value);
    if (drive_valid[input_id]) return 1'b0;
    if (check_dead_time && has_last[input_id] && earlier(
            stamp, last_time[input_id] + time_t'(DEAD_TIME_FLOOR * PERIOD_U)
        )) begin
      return 1'b0;
    end
    if (earlier(stamp, previous_bound)) begin
      $fatal(1, "cycle %0d: stimulus for input %0d at %0h is before the previous bound %0h", cycle,
             input_id, stamp, previous_bound);
    end
    drive_valid[input_id] = 1'b1;
    drive_event[input_id].time_stamp = stamp;
    drive_event[input_id].code = CODE_W'($urandom);
    drive_event[input_id].gap = GAP_W'($urandom);
    drive_event[input_id].bank = 1'($urandom);
    last_time[input_id] = stamp;
    has_last[input_id] = 1'b1;
    return 1'b1;
  endfunction

  function automatic int unsigned random_table();
    case ($urandom_range(
        0, 7
    ))
      0: return 0;
      1: return TABLE_MAX;
      default: return $urandom_range(0, TABLE_MAX);
    endcase
  endfunction

  task automatic apply_reset(input int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) next_cycle();
    rst_n = 1'b1;
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) next_cycle();
  endtask

  // Random traffic in phases: exactly two events a cycle, bursts at the full
  // front-end rate, and calm stretches at about one a cycle that drain them
  typedef enum {
    PHASE_STEADY,
    PHASE_BURST,
    PHASE_CALM
  } phase_e;

  // The generator calms down past this many events in flight, so that the
  // offered load never exceeds what two lanes can carry for long
  localparam int unsigned BACKLOG_LIMIT = 48;

  int unsigned max_backlog = 0;
  int unsigned max_input_backlog = 0;

  task automatic random_traffic(input int unsigned cycles, input int unsigned ready_drop_permille,
                                input int unsigned reset_permille);
    phase_e      phase = PHASE_CALM;
    int unsigned phase_left = 0;
    logic        first_after_reset = 1'b0;
    for (int unsigned step = 0; step < cycles; step++) begin
      int unsigned wanted;
      int unsigned sent;
      int unsigned order  [NUM_INPUTS];
      next_cycle();
      if (reset_permille != 0 && $urandom_range(0, 999) < reset_permille) begin
        rst_n = 1'b0;
        repeat ($urandom_range(1, 5)) next_cycle();
        rst_n = 1'b1;
        first_after_reset = 1'b1;
      end
      if (phase_left == 0 && pending.size() > BACKLOG_LIMIT) begin
        phase = PHASE_CALM;
        phase_left = $urandom_range(20, 60);
      end
      if (phase_left == 0) begin
        case ($urandom_range(
            0, 9
        ))
          0, 1: begin
            phase = PHASE_BURST;
            phase_left = $urandom_range(2, 10);
          end
          2, 3, 4, 5: begin
            phase = PHASE_STEADY;
            phase_left = $urandom_range(50, 200);
          end
          default: begin
            phase = PHASE_CALM;
            phase_left = $urandom_range(20, 60);
          end
        endcase
      end
      phase_left--;
      ready_drive = !ready_last || phase == PHASE_STEADY ||
          $urandom_range(0, 999) >= ready_drop_permille;

      case (phase)
        PHASE_STEADY: wanted = 2;
        PHASE_BURST: wanted = NUM_INPUTS;
        default: wanted = $urandom_range(0, 2);
      endcase
      if (first_after_reset) wanted = NUM_INPUTS;
      first_after_reset = 1'b0;

      foreach (order[index]) order[index] = index;
      order.shuffle();
      sent = 0;
      foreach (order[index]) begin
        if (sent < wanted && offer(order[index], count, random_table(), skew[order[index]])) begin
          sent++;
        end
      end

      if (pending.size() > max_backlog) max_backlog = pending.size();
      for (int input_index = 0; input_index < NUM_INPUTS; input_index++) begin
        if (count_pending(input_index) > max_input_backlog) begin
          max_input_backlog = count_pending(input_index);
        end
      end
    end
    next_cycle();
    ready_drive = 1'b1;
  endtask

  task automatic drain();
    ready_drive = 1'b1;
    idle(latency_limit + 40);
    if (pending.size() != 0) begin
      $error("%0d events were never emitted", pending.size());
      errors += pending.size();
    end
  endtask

  // Directed cases
  task automatic run_lone();
    latency_limit = LONE_LATENCY;
    while (count != coarse_t'(1000)) next_cycle();
    void'(offer(3, count, 0, 0));
    idle(30);
    if (emitted != 1) begin
      $error("the lone event was emitted %0d times", emitted);
      errors++;
    end
    if (earlier(lanes.watermark, event_time(1000, 0, 0))) begin
      $error("the watermark %0h never passed the lone event", lanes.watermark);
      errors++;
    end
  endtask

  task automatic run_ties();
    latency_limit = 8;
    idle(5);
    for (int input_index = NUM_INPUTS - 1; input_index >= 0; input_index--) begin
      void'(offer(input_index, count, 2048, 0));
    end
    idle(20);
    for (int input_index = 0; input_index < NUM_INPUTS; input_index++) begin
      void'(offer(input_index, count, 100, 0));
    end
    idle(20);
  endtask

  // Input 0's second hit must not be held behind its own head
  ref_event_t review_order[$];
  coarse_t    review_start;
  task automatic run_review();
    coarse_t start;
    latency_limit = 16;
    idle(5);
    start = count;
    review_start = count;
    for (int input_index = 1; input_index < NUM_INPUTS; input_index++) begin
      void'(offer(input_index, start, 3000 - 10 * input_index, 0));
    end
    void'(offer(0, start, 100, 0));
    next_cycle();
    next_cycle();
    void'(offer(0, start + 2, 100, 0));
    next_cycle();
    void'(offer(1, start + 3, 100, 0));
    idle(20);
  endtask

  always @(posedge clk) begin
    if (rst_n && test_name == "review") begin
      for (int lane_index = 0; lane_index < LANES; lane_index++) begin
        if (lanes.valid[lane_index]) begin
          ref_event_t got;
          got.time_stamp = lanes.lane[lane_index].time_stamp;
          got.input_id   = int'(lanes.lane[lane_index].input_id);
          review_order.push_back(got);
        end
      end
    end
  end

  task automatic check_review(input coarse_t start);
    int unsigned expected_input [$];
    coarse_t     expected_coarse[$];
    for (int input_index = 1; input_index < NUM_INPUTS; input_index++) begin
      expected_input.push_back(input_index);
      expected_coarse.push_back(start);
    end
    expected_input.push_back(0);
    expected_coarse.push_back(start);
    expected_input.push_back(0);
    expected_coarse.push_back(start + 2);
    expected_input.push_back(1);
    expected_coarse.push_back(start + 3);
    if (review_order.size() != expected_input.size()) begin
      $error("review case: %0d events out, expected %0d", review_order.size(),
             expected_input.size());
      errors++;
      return;
    end
    foreach (expected_input[index]) begin
      if (review_order[index].input_id != expected_input[index]
          || review_order[index].time_stamp[TIME_W-1:TICK] > expected_coarse[index]
          || review_order[index].time_stamp[TIME_W-1:TICK] + 1 < expected_coarse[index]) begin
        $error("review case: event %0d is input %0d at %0h, expected input %0d of coarse %0d",
               index, review_order[index].input_id, review_order[index].time_stamp,
               expected_input[index], expected_coarse[index]);
        errors++;
      end
    end
  endtask

  task automatic run_overflow();
    coarse_t held;
    expect_drops = 1'b1;
    idle(5);
    // A held capture count keeps every new event ineligible, so nothing leaves
    freeze = 1'b1;
    held   = count;
    idle(3);
    for (int step = 0; step < DEPTH + NUM_INPUTS - 1; step++) begin
      for (int input_index = 0; input_index < NUM_INPUTS; input_index++) begin
        if (step < DEPTH + input_index) begin
          void'(offer(input_index, held, 0, SKEW_LOW + 600 * step + input_index, 1'b0));
        end
      end
      next_cycle();
    end
    idle(3);
    freeze = 1'b0;
    idle(DEPTH * NUM_INPUTS);
    for (int input_index = 0; input_index < NUM_INPUTS; input_index++) begin
      if (drops_seen[input_index] != input_index || drops_expected[input_index] != input_index) begin
        $error("input %0d: %0d overflow pulses, %0d modelled, expected %0d", input_index,
               drops_seen[input_index], drops_expected[input_index], input_index);
        errors++;
      end
    end
  endtask

  task automatic run_ready();
    for (int round = 0; round < 40; round++) begin
      random_traffic(20, 0, 0);
      ready_drive = 1'b0;
      next_cycle();
      ready_drive = 1'b1;
    end
  endtask

  // A backward time-base load between two stretches of traffic, after every
  // input has been idle for 64 cycles. The watermark restarts from the new
  // count, so the bench's own watermark checks pause over the restart.
  task automatic run_load();
    random_traffic(2000, 30, 0);
    idle(64);
    @(negedge clk);
    count = count - coarse_t'(1 << 20) - coarse_t'($urandom_range(0, 1 << 20));
    previous_bound = bound_of(count);
    foreach (has_last[index]) has_last[index] = 1'b0;
    load_hold = 16;
    idle(20);
    random_traffic(2000, 30, 0);
  endtask

  task automatic run_first_after_reset();
    for (int round = 0; round < 4; round++) begin
      apply_reset(round + 1);
      for (int input_index = 0; input_index < NUM_INPUTS; input_index++) begin
        void'(offer(input_index, count, random_table(), skew[input_index]));
      end
      random_traffic(30, 50, 0);
      idle(10);
    end
  endtask

  int unsigned cycles_arg;
  longint unsigned start_arg;
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("cycles=%d", cycles_arg)) cycles_arg = 4000;
    if (!$value$plusargs("start=%d", start_arg)) start_arg = 990;
    rst_n = 1'b0;
    ready_drive = 1'b1;
    count = coarse_t'(start_arg);
    previous_bound = bound_of(count);
    clear_drive();
    foreach (skew[index]) begin
      skew[index] = 0;
      has_last[index] = 1'b0;
      drops_seen[index] = 0;
      drops_expected[index] = 0;
    end
    drop_next = '0;
    if (test_name == "skew") begin
      foreach (skew[index]) skew[index] = index[0] ? SKEW_HIGH : SKEW_LOW;
    end else if (test_name != "review" && test_name != "ties" && test_name != "lone") begin
      foreach (skew[index]) skew[index] = $urandom_range(0, 16383) - 8192;
    end
    $display("%s: capture count starts at %0d, skews %p", test_name, count, skew);
    apply_reset(4);

    case (test_name)
      "lone": run_lone();
      "ties": run_ties();
      "review": run_review();
      "overflow": run_overflow();
      "skew": random_traffic(cycles_arg, 20, 0);
      "ready": run_ready();
      "random": random_traffic(cycles_arg, 30, 0);
      "reset": random_traffic(cycles_arg, 30, 4);
      "first": run_first_after_reset();
      "load": run_load();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    drain();
    if (test_name == "review") check_review(review_start);
    if (emitted == 0) begin
      $error("no event was emitted");
      errors++;
    end
    $display(
        "%s: %0d events accepted, %0d emitted, %0d cycles, backlog up to %0d (%0d on one input)",
        test_name, accepted, emitted, cycle, max_backlog, max_input_backlog);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
