// Record DMA bench: record source, AXI memory, a host that reads the ring, and the checks
module tb_abq_dma;
  import abq_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam int ERROR_PRINT_LIMIT = 20;
  localparam int REPORT_SLACK = 8;
  localparam int IDLE_BOUND = 3000;
  localparam int BUFFER_WORDS = 2 * DMA_BUFFER_BEATS;
  localparam int W_FIFO_SLACK = 12;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  typedef struct {
    bit frame;
    logic [63:0] first;
    logic [63:0] second;
    longint unsigned sent_cycle;
  } record_s;

  // Design under test and memory
  logic clk;
  logic rst_n;

  abq_record_if rec ();
  abq_dma_ctl_if ctl ();
  abq_axi_wr_if axi ();

  abq_dma u_dma (
      .clk  (clk),
      .rst_n(rst_n),
      .rec  (rec),
      .ctl  (ctl),
      .axi  (axi)
  );

  tb_abq_dma_mem u_mem (
      .clk  (clk),
      .rst_n(rst_n),
      .axi  (axi)
  );

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  // Test state
  string test_name;
  int unsigned errors;
  longint unsigned cycle;
  longint unsigned max_cycles;

  function automatic void fail(input string text);
    errors++;
    if (errors <= ERROR_PRINT_LIMIT) $error("%0d: %s", cycle, text);
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (cycle > max_cycles) begin
      $fatal(1, "watchdog: test %s ran past %0d cycles", test_name, max_cycles);
    end
  end

  // Registers as the CSR would drive them
  logic run;
  logic [39:0] ring_base;
  int unsigned ring_bytes;
  logic wb_enable;
  logic [39:0] wb_addr;
  logic [15:0] irq_count;
  logic [23:0] irq_timeout;
  logic error_clear;
  logic [31:0] host_rd_reg;

  assign ctl.ring_base = ring_base;
  assign ctl.ring_size = ring_bytes;
  assign ctl.ring_rd = host_rd_reg;
  assign ctl.wb_enable = wb_enable;
  assign ctl.wb_addr = wb_addr;
  assign ctl.irq_count = irq_count;
  assign ctl.irq_timeout = irq_timeout;
  assign ctl.error_clear = error_clear;
  assign rec.mapped_slot = '0;
  assign rec.covered = '0;
  assign rec.slot_class = '0;
  assign rec.restart = 1'b0;
  assign rec.reconfig = 1'b0;
  assign rec.sift_cfg = SIFT_CFG_RESET;
  assign rec.decoy_cfg = DECOY_CFG_RESET;

  function automatic longint unsigned ring_words();
    return longint'(ring_bytes) / 8;
  endfunction

  function automatic longint unsigned entry_addr(input longint unsigned entry);
    return longint'(ring_base) + 8 * entry;
  endfunction

  function automatic longint unsigned ring_distance(input longint unsigned from,
                                                    input longint unsigned to);
    return (to + ring_words() - from) % ring_words();
  endfunction

  // Record source: lanes are drawn per cycle, frame starts take both lanes of one cycle
  bit source_on;
  bit directed_only;
  int unsigned lane_permille;
  int unsigned frame_permille;
  record_s directed[$];
  record_s expected[$];
  record_s held;
  bit held_valid;
  longint unsigned next_id;
  longint unsigned sent_records;
  longint unsigned sent_words;

  function automatic record_s make_record(input bit frame);
    record_s made;
    made.frame = frame;
    if (frame) begin
      made.first = pack_frame_first(1'($urandom), 1'($urandom), FRAME_W'(next_id));
      made.second = pack_frame_second(servo_state_e'($urandom_range(6)), DCO_W'($urandom),
                                      PHASE_ERR_W'($urandom));
    end else begin
      made.first  = {1'b0, 3'($urandom), 4'($urandom), 12'($urandom), 44'(next_id)};
      made.second = '0;
    end
    next_id++;
    return made;
  endfunction

  task automatic send(input record_s sent);
    sent.sent_cycle = cycle;
    expected.push_back(sent);
    sent_records++;
    sent_words += sent.frame ? 2 : 1;
  endtask

  always @(posedge clk) begin
    int unsigned lanes;
    int unsigned placed;
    if (!rst_n) begin
      expected.delete();
      sent_records = 0;
      sent_words   = 0;
    end
    rec.valid <= '0;
    rec.frame_start <= 1'b0;
    placed = 0;
    if (source_on) begin
      lanes  = 32'($urandom_range(999) < lane_permille) + 32'($urandom_range(999) < lane_permille);
      placed = 0;
      while (placed < lanes) begin
        if (!held_valid && directed_only && directed.size() == 0) break;
        if (!held_valid) begin
          held = directed.size() != 0 ? directed.pop_front() :
              make_record($urandom_range(999) < frame_permille);
          held_valid = 1'b1;
        end
        if (held.frame) begin
          if (placed != 0 || lanes != 2) break;
          rec.valid <= 2'b11;
          rec.word[0] <= held.first;
          rec.word[1] <= held.second;
          rec.frame_start <= 1'b1;
          placed = 2;
        end else begin
          rec.valid[placed] <= 1'b1;
          rec.word[placed]  <= held.first;
          placed++;
        end
        send(held);
        held_valid = 1'b0;
      end
    end
    // The run state comes with the records, as the slot map applies it: a
    // record sent after RUN fell still belongs to the run, which then ends
    // in the next cycle
    rec.run <= run || placed != 0;
  end

  // Host: reads reported entries in record order and frees them
  bit host_on;
  bit host_restart;
  int unsigned host_delay_max;
  bit host_partial;
  longint unsigned host_rd;
  int unsigned host_wait;
  bit host_wake;
  longint unsigned consumed_records;
  longint unsigned lost_records;
  longint unsigned marker_count;
  longint unsigned bus_markers;
  longint unsigned bus_marker_entry;
  logic [2:0] marker_reasons_seen;
  longint unsigned first_marker_entry;
  bit first_marker_seen;
  bit straddle_seen;
  bit block_split_seen;
  longint unsigned ring_pulses;
  logic [31:0] pulse_ring_wr;
  longint unsigned ring_drop_pulses;
  longint unsigned buffer_drop_pulses;
  longint unsigned error_pulses;
  longint unsigned pulses_in_error;
  longint unsigned words_consumed;

  function automatic bit read_entry(input longint unsigned entry, output logic [63:0] word);
    if (!u_mem.read_word(entry_addr(entry), word)) begin
      fail($sformatf("host: entry %0d below RING_WR was never written", entry));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // One record from the ring against the oldest expected one; returns its length in words
  function automatic int take_record(input longint unsigned entry, input longint unsigned limit);
    logic [63:0] word;
    logic [63:0] second;
    record_s head;
    if (!read_entry(entry, word)) return 1;
    if (word[63:60] == REC_CODE_DROP) begin
      longint unsigned lost;
      lost = word[31:0];
      marker_count++;
      marker_reasons_seen |= word[58:56];
      if (word[56+DROP_BUS_ERROR]) begin
        bus_markers++;
        bus_marker_entry = entry;
      end
      if (!first_marker_seen) begin
        first_marker_seen  = 1'b1;
        first_marker_entry = words_consumed;
      end
      if (word[59] || word[55:32] != '0) fail($sformatf("host: malformed drop marker %h", word));
      if (lost > expected.size()) begin
        fail($sformatf("host: marker loses %0d records, only %0d outstanding", lost, expected.size()
             ));
        lost = expected.size();
      end
      repeat (lost) void'(expected.pop_front());
      lost_records += lost;
      return 1;
    end
    if (expected.size() == 0) begin
      fail($sformatf("host: entry %0d holds %h but no record is outstanding", entry, word));
      return 1;
    end
    head = expected.pop_front();
    if (word != head.first)
      fail($sformatf("host: entry %0d holds %h, expected %h", entry, word, head.first));
    consumed_records++;
    if (!head.frame) return 1;
    if (ring_distance(entry, limit) < 2) begin
      fail($sformatf("host: RING_WR stops inside the frame start at entry %0d", entry));
      return 1;
    end
    if (entry == ring_words() - 1) straddle_seen = 1'b1;
    if (entry % 32 == 31) block_split_seen = 1'b1;
    if (read_entry((entry + 1) % ring_words(), second) && second != head.second) begin
      fail($sformatf(
           "host: entry %0d holds %h, expected frame second word %h", entry + 1, second, head.second
           ));
    end
    return 2;
  endfunction

  task automatic host_consume(input longint unsigned limit);
    longint unsigned stop;
    stop = limit;
    if (host_partial && ring_distance(host_rd, limit) > 1 && $urandom_range(1)) begin
      stop = (host_rd + $urandom_range(ring_distance(host_rd, limit))) % ring_words();
    end
    while (host_rd != stop) begin
      int taken;
      taken = take_record(host_rd, limit);
      for (int word = 0; word < taken; word++) begin
        u_mem.forget_word(entry_addr(host_rd));
        host_rd = (host_rd + 1) % ring_words();
        words_consumed++;
      end
      if (taken == 2 && ring_distance(host_rd, stop) > ring_distance(host_rd, limit))
        stop = host_rd;
    end
    host_rd_reg <= 32'(host_rd * 8);
  endtask

  // Completion model: entries whose burst had an OKAY B, in ring order from RING_WR
  bit report_checks;
  bit report_count_checks;
  longint unsigned complete_ahead;
  longint unsigned last_ring_wr;
  longint unsigned late_cycles;
  longint unsigned reports;
  longint unsigned min_report_words;
  bit last_rst_n;

  // Runs at each edge before the host frees anything
  task automatic track_completion();
    longint unsigned wr;
    longint unsigned reportable;
    longint unsigned complete_ptr;
    logic [63:0] prior_word;
    if (!rst_n || ring_words() == 0) begin
      complete_ahead = 0;
      last_ring_wr = 0;
      late_cycles = 0;
    end else begin
      wr = longint'(ctl.ring_wr) / 8;
      if (wr != last_ring_wr && last_rst_n) begin
        longint unsigned advance;
        advance = ring_distance(last_ring_wr, wr);
        reports++;
        if (advance < min_report_words) min_report_words = advance;
        if (report_checks) begin
          for (
              longint unsigned entry = last_ring_wr; entry != wr; entry = (entry + 1) % ring_words()
          ) begin
            if (!u_mem.complete.exists(entry_addr(entry))) begin
              fail($sformatf("RING_WR moved to %0d past entry %0d, which has no OKAY B", wr, entry
                   ));
              break;
            end
          end
        end
        late_cycles = 0;
        complete_ahead = complete_ahead > advance ? complete_ahead - advance : 0;
      end
      last_ring_wr = wr;
      complete_ptr = (wr + complete_ahead) % ring_words();
      for (int step = 0; step < 8; step++) begin
        if (!u_mem.complete.exists(entry_addr(complete_ptr))) break;
        if ((complete_ptr + 1) % ring_words() == host_rd) break;
        complete_ptr = (complete_ptr + 1) % ring_words();
        complete_ahead++;
      end
      reportable = complete_ptr;
      if (reportable != wr && u_mem.read_word(
              entry_addr((reportable + ring_words() - 1) % ring_words()), prior_word
          ) && is_frame_first(
              prior_word
          )) begin
        reportable = (reportable + ring_words() - 1) % ring_words();
      end
      if (report_checks && run && !ctl.error && !wb_enable && ring_distance(
              wr, reportable
          ) >= longint'(irq_count) && reportable != wr) begin
        late_cycles++;
        if (late_cycles == REPORT_SLACK) begin
          fail($sformatf(
               "no report with %0d complete words waiting (IRQ_COUNT %0d)",
               ring_distance(
                   wr, reportable
               ),
               irq_count
               ));
        end
      end else begin
        late_cycles = 0;
      end
    end
  endtask

  always @(posedge clk) begin
    track_completion();
    last_rst_n <= rst_n;
    if (!rst_n || host_restart) begin
      host_rd = 0;
      host_rd_reg <= '0;
      host_wake = 1'b0;
    end else begin
      if (ctl.ring_pulse) begin
        ring_pulses++;
        pulse_ring_wr = ctl.ring_wr;
        if (ctl.error) pulses_in_error++;
        host_wake = 1'b1;
        host_wait = $urandom_range(host_delay_max);
        // A writeback whose own B failed may have left the old pointer in memory
        if (wb_enable && !u_mem.watch_last_error) begin
          logic [63:0] pointer;
          if (!u_mem.read_word({wb_addr[39:3], 3'b000}, pointer)) begin
            fail("writeback: no pointer in memory at the interrupt");
          end else if (pointer != 64'(ctl.ring_wr)) begin
            fail($sformatf("writeback: memory holds %h, RING_WR is %h", pointer, ctl.ring_wr));
          end
        end
      end
      if (ctl.ring_drop_pulse) ring_drop_pulses++;
      if (ctl.buffer_drop_pulse) buffer_drop_pulses++;
      if (ctl.error_pulse) error_pulses++;
      if (host_on && host_wake) begin
        if (host_wait != 0) begin
          host_wait--;
        end else begin
          host_wake = 1'b0;
          if (ring_words() != 0) host_consume(longint'(ctl.ring_wr) / 8);
          // A partial read comes back for the rest
          if (host_rd != longint'(ctl.ring_wr) / 8) begin
            host_wake = 1'b1;
            host_wait = $urandom_range(host_delay_max);
          end
        end
      end
    end
  end

  // IDLE against the work the DMA still owes: a record at its input, completed words not
  // reported, a pointer writeback, and with RUN = 1 the bus-error marker
  bit idle_checks;
  bit record_presented;
  bit wb_owed;
  bit marker_owed;
  bit error_before;
  int unsigned run_age;
  int unsigned config_age;
  logic [31:0] owed_last_wr;
  logic [39:0] owed_last_base;
  int unsigned owed_last_bytes;
  longint unsigned idle_violations;

  function automatic bit completed_unreported();
    longint unsigned entry;
    logic [63:0] word;
    if (ring_words() == 0 || config_age < 8) return 1'b0;
    entry = longint'(ctl.ring_wr) / 8;
    if (!u_mem.complete.exists(entry_addr(entry))) return 1'b0;
    // The first word of a frame start whose second word failed is not reportable
    if (u_mem.read_word(
            entry_addr(entry), word
        ) && is_frame_first(
            word
        ) && !u_mem.complete.exists(
            entry_addr((entry + 1) % ring_words())
        )) begin
      return 1'b0;
    end
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    record_presented = rec.valid != '0;
    if (!rst_n) begin
      wb_owed = 1'b0;
      marker_owed = 1'b0;
      error_before = 1'b0;
      run_age = 0;
      config_age = 0;
    end else begin
      if (ring_base != owed_last_base || ring_bytes != owed_last_bytes) config_age = 0;
      else if (config_age < 16) config_age++;
      if (ctl.ring_pulse || config_age < 8) wb_owed = 1'b0;
      if (ctl.ring_wr != owed_last_wr && wb_enable && config_age >= 8) wb_owed = 1'b1;
      if (ctl.error_pulse) marker_owed = 1'b1;
      if (axi.wvalid && axi.wready && !ctl.error) begin
        for (int half = 0; half < 2; half++) begin
          logic [63:0] word;
          word = axi.wdata[64*half+:64];
          if (axi.wstrb[8*half] && word[63:60] == REC_CODE_DROP && word[56+DROP_BUS_ERROR]) begin
            marker_owed = 1'b0;
          end
        end
      end
      if (error_before && !ctl.error) u_mem.hold_complete = 1'b0;
      error_before = ctl.error;
      run_age = !run ? 0 : run_age < 16 ? run_age + 1 : run_age;
    end
    owed_last_wr = ctl.ring_wr;
    owed_last_base = ring_base;
    owed_last_bytes = ring_bytes;
  end

  // In the error state IDLE sets within ERROR_IDLE_BOUND cycles of the last bus activity
  localparam int ERROR_IDLE_BOUND = 10;
  longint unsigned bus_active_cycle;

  always @(posedge clk) begin
    if (!rst_n || axi.awvalid || axi.wvalid || axi.bvalid || u_mem.aw_q.size() != 0
        || u_mem.w_q.size() != 0 || u_mem.b_q.size() != 0) begin
      bus_active_cycle = cycle;
    end
  end

  task automatic idle_violation(input string text);
    idle_violations++;
    fail(text);
  endtask

  always @(negedge clk) begin
    if (idle_checks && rst_n && ctl.error && !ctl.idle
        && cycle > bus_active_cycle + ERROR_IDLE_BOUND) begin
      idle_violation(
          $sformatf(
          "IDLE clear in the error state %0d cycles after the last B", cycle - bus_active_cycle));
    end
    if (idle_checks && rst_n && ctl.idle && !ctl.error) begin
      if (record_presented) idle_violation("IDLE set in the cycle after a record arrived");
      if (wb_owed) idle_violation("IDLE set with a pointer writeback owed");
      if (marker_owed && run && run_age >= 4)
        idle_violation("IDLE set with RUN = 1 and the bus-error marker not written");
      if (completed_unreported()) begin
        idle_violation(
            $sformatf(
            "IDLE set with the word at RING_WR %0d complete and not reported", ctl.ring_wr / 8));
      end
    end
  end

  // Firmware that clears DMA_ERR some time after the error
  bit auto_clear;
  int unsigned clear_delay_max;
  int unsigned clear_wait;

  always @(negedge clk) begin
    if (auto_clear) begin
      error_clear = 1'b0;
      if (ctl.error) begin
        if (clear_wait == 0) begin
          error_clear = 1'b1;
          clear_wait  = $urandom_range(clear_delay_max);
        end else begin
          clear_wait--;
        end
      end
    end
  end

  // Sequencing helpers, all changes at the falling edge
  task automatic cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic reset_dut(input int length);
    @(negedge clk);
    rst_n = 1'b0;
    cycles(length);
    rst_n = 1'b1;
  endtask

  task automatic clear_error();
    @(negedge clk);
    error_clear = 1'b1;
    @(negedge clk);
    error_clear = 1'b0;
  endtask

  task automatic wait_idle(input string what);
    int count;
    count = 0;
    while (!ctl.idle) begin
      @(negedge clk);
      count++;
      if (count > IDLE_BOUND) begin
        fail($sformatf("%s: DMA not idle after %0d cycles", what, IDLE_BOUND));
        return;
      end
    end
  endtask

  // For the firmware's clear of DMA_ERR to release the error state
  task automatic wait_released(input string what);
    int count;
    count = 0;
    while (ctl.error) begin
      @(negedge clk);
      count++;
      if (count > IDLE_BOUND) begin
        fail($sformatf("%s: DMA_ERR not released after %0d cycles", what, IDLE_BOUND));
        return;
      end
    end
  endtask

  task automatic wait_accounted(input int bound);
    int count;
    count = 0;
    while (held_valid || directed.size() != 0 || expected.size() != 0) begin
      @(negedge clk);
      count++;
      if (count > bound) begin
        fail($sformatf("%0d records sent are neither in the ring nor in a marker", expected.size()
             ));
        return;
      end
    end
  endtask

  // End of a test: write any pending marker, drain with RUN = 0, read the rest, check totals
  task automatic finish_traffic();
    directed_only = 1'b1;
    if (directed.size() != 0 || held_valid) begin
      source_on = 1'b1;
      while (directed.size() != 0 || held_valid) cycles(1);
    end
    source_on = 1'b0;
    cycles(4);
    irq_timeout = 64;
    host_delay_max = 4;
    host_on = 1'b1;
    wait_accounted(200000);
    run = 1'b0;
    wait_idle("drain");
    cycles(20);
    if (expected.size() != 0)
      fail($sformatf("%0d records never reached the host", expected.size()));
    if (longint'(ctl.drop_ring) + longint'(ctl.drop_buffer) + longint'(ctl.drop_bus) != lost_records) begin
      fail($sformatf(
           "drop counters %0d + %0d + %0d, markers account for %0d",
           ctl.drop_ring,
           ctl.drop_buffer,
           ctl.drop_bus,
           lost_records
           ));
    end
    if ((ctl.drop_ring != 0) != (ring_drop_pulses != 0))
      fail("RING_DROP pulses do not match DROP_RING");
    if ((ctl.drop_buffer != 0) != (buffer_drop_pulses != 0))
      fail("BUFFER_DROP pulses do not match DROP_BUFFER");
    if (longint'(ctl.ring_wr) / 8 != host_rd) fail("host did not reach RING_WR");
    if (report_count_checks && reports != ring_pulses)
      fail($sformatf("%0d reports moved RING_WR, %0d RING interrupts", reports, ring_pulses));
    if (wb_enable && ring_pulses != u_mem.watch_responses) begin
      fail($sformatf(
           "%0d RING interrupts, %0d writeback responses", ring_pulses, u_mem.watch_responses));
    end
  endtask

  task automatic configure(input int unsigned bytes);
    ring_base = 40'h12_3450_0000;
    ring_bytes = bytes;
    wb_enable = 1'b0;
    wb_addr = 40'h0F_0000_1008;
    irq_count = 16'd64;
    irq_timeout = 24'd3840;
    error_clear = 1'b0;
    run = 1'b0;
    source_on = 1'b0;
    directed_only = 1'b0;
    lane_permille = 500;
    frame_permille = 20;
    host_on = 1'b1;
    host_delay_max = 20;
    host_partial = 1'b1;
    report_checks = 1'b1;
    report_count_checks = 1'b1;
    idle_checks = 1'b1;
    min_report_words = '1;
    u_mem.aw_ready_percent = 100;
    u_mem.w_ready_percent = 100;
    u_mem.b_latency_min = 1;
    u_mem.b_latency_max = 20;
  endtask

  // Error-state tests: a fixed B latency, reports held back, one failing burst at an offset
  task automatic configure_error(input logic [15:0] count, input int unsigned latency,
                                 input int unsigned fail_offset);
    configure(4096);
    irq_count = count;
    irq_timeout = '1;
    report_checks = 1'b0;
    u_mem.b_latency_min = latency;
    u_mem.b_latency_max = latency;
    u_mem.fail_addr.push_back(ring_base + fail_offset);
  endtask

  // The ring is taken while RUN = 0 and idle, a few cycles after reset
  task automatic start();
    u_mem.watch_addr = {wb_addr[39:3], 3'b000};
    reset_dut(5);
    cycles(12);
    run = 1'b1;
  endtask

  function automatic int unsigned pick(input int unsigned choices[]);
    return choices[$urandom_range(choices.size()-1)];
  endfunction

  // Random configuration and phases: traffic, stalls, RUN = 0, a new ring, bus errors
  task automatic test_random(input int phases);
    configure(pick('{256, 512, 1024, 4096, 16384}));
    irq_count = 16'(pick('{0, 1, 7, 32, 200}));
    irq_timeout = 24'(pick('{0, 1, 5, 60, 700}));
    wb_enable = 1'($urandom);
    wb_addr = {36'h0F_0000_300, 1'($urandom), 3'b000};
    u_mem.aw_ready_percent = $urandom_range(100, 30);
    u_mem.w_ready_percent = $urandom_range(100, 30);
    u_mem.b_latency_min = $urandom_range(50, 1);
    u_mem.b_latency_max = u_mem.b_latency_min + $urandom_range(350);
    u_mem.write_failed_data = 1'($urandom);
    host_delay_max = pick('{0, 10, 60, 300});
    host_partial = 1'($urandom);
    lane_permille = $urandom_range(1000, 100);
    frame_permille = pick('{0, 20, 200});
    report_checks = 1'b0;
    report_count_checks = 1'b0;
    auto_clear = 1'b1;
    clear_delay_max = pick('{0, 5, 200});
    $display(
        "random: ring %0d bytes, IRQ_COUNT %0d, IRQ_TIMEOUT %0d, WB_EN %0d, AXI %0d/%0d %%, B %0d..%0d, host delay %0d, lanes %0d/1000, frames %0d/1000",
        ring_bytes, irq_count, irq_timeout, wb_enable, u_mem.aw_ready_percent,
        u_mem.w_ready_percent, u_mem.b_latency_min, u_mem.b_latency_max, host_delay_max,
        lane_permille, frame_permille);
    start();
    source_on = 1'b1;
    for (int phase = 0; phase < phases; phase++) begin
      case ($urandom_range(
          5
      ))
        0: begin
          u_mem.stall = 1'b1;
          cycles($urandom_range(800, 10));
          u_mem.stall = 1'b0;
        end
        1: begin
          source_on = 1'b0;
          run = 1'b0;
          cycles($urandom_range(600, 1));
          run = 1'b1;
          source_on = 1'b1;
        end
        2: begin
          u_mem.fail_addr.push_back(ring_base + 40'(256 * $urandom_range(ring_bytes / 256 - 1)));
          u_mem.fail_resp = 2'($urandom_range(3, 2));
        end
        3: begin
          // A new ring, taken while stopped and idle. In the error state the DMA is idle with
          // completed records still unreported, so we wait for the release and then for the
          // report that follows it.
          source_on = 1'b0;
          run = 1'b0;
          wait_idle("before a new ring");
          wait_released("before a new ring");
          wait_idle("before a new ring, after the error state");
          while (host_wake) cycles(1);
          for (longint unsigned entry = 0; entry < ring_words(); entry++) begin
            u_mem.forget_word(entry_addr(entry));
          end
          ring_base = ring_base + 40'h10_0000;
          ring_bytes = pick('{256, 1024, 2048});
          host_restart = 1'b1;
          cycles(1);
          host_restart = 1'b0;
          cycles(8);
          run = 1'b1;
          source_on = 1'b1;
        end
        default: ;
      endcase
      cycles($urandom_range(3000, 200));
    end
    u_mem.fail_addr.delete();
    finish_traffic();
    $display("random: %0d markers, %0d bus-error markers, DROP %0d/%0d/%0d", marker_count,
             bus_markers, ctl.drop_ring, ctl.drop_buffer, ctl.drop_bus);
  endtask

  // Tests
  task automatic test_pack();
    configure(1024);
    irq_count = 16;
    irq_timeout = 40;
    host_delay_max = 3;
    u_mem.b_latency_max = 12;
    // A frame start across a block end, then one across the ring end
    repeat (31) directed.push_back(make_record(1'b0));
    directed.push_back(make_record(1'b1));
    repeat (94) directed.push_back(make_record(1'b0));
    directed.push_back(make_record(1'b1));
    start();
    lane_permille = 300;
    source_on = 1'b1;
    cycles(3000);
    lane_permille  = 650;
    frame_permille = 60;
    host_delay_max = 30;
    cycles(6000);
    finish_traffic();
    if (!straddle_seen) fail("no frame start crossed the ring end");
    if (!block_split_seen) fail("no frame start crossed a block end");
    if (u_mem.strobe_low_only == 0 || u_mem.strobe_high_only == 0) begin
      fail($sformatf(
           "partial beats: %0d lower-only, %0d upper-only",
           u_mem.strobe_low_only,
           u_mem.strobe_high_only
           ));
    end
    $display("pack: %0d records, %0d lost, %0d lower-only and %0d upper-only beats, %0d reports",
             consumed_records, lost_records, u_mem.strobe_low_only, u_mem.strobe_high_only,
             reports);
  endtask

  task automatic test_ring_full();
    configure(512);
    irq_count = 1;
    irq_timeout = 50;
    host_on = 1'b0;
    repeat (62) directed.push_back(make_record(1'b0));
    directed.push_back(make_record(1'b1));
    repeat (37) directed.push_back(make_record(1'b0));
    start();
    lane_permille = 1000;
    directed_only = 1'b1;
    source_on = 1'b1;
    while (directed.size() != 0 || held_valid) cycles(1);
    source_on = 1'b0;
    directed_only = 1'b0;
    cycles(200);
    if (ctl.drop_ring != 38) fail($sformatf("DROP_RING %0d, expected 38", ctl.drop_ring));
    if (ctl.drop_buffer != 0 || ctl.drop_bus != 0) fail("drops counted as buffer or bus");
    if (ctl.ring_wr != 63 * 8) fail($sformatf("RING_WR %0d, expected %0d", ctl.ring_wr, 63 * 8));
    if (ring_drop_pulses == 0) fail("no RING_DROP pulse");
    host_on   = 1'b1;
    host_wake = 1'b1;
    cycles(50);
    repeat (10) directed.push_back(make_record(1'b0));
    source_on = 1'b1;
    finish_traffic();
    // The frame start leaves one free entry, which the marker for it takes
    if (!first_marker_seen || first_marker_entry != 62) begin
      fail($sformatf("first drop marker at word %0d, expected 62", first_marker_entry));
    end
    if (lost_records != 38 || marker_count != 2 || marker_reasons_seen != 3'b001) begin
      fail($sformatf(
           "markers: %0d lost, %0d markers, reasons %b",
           lost_records,
           marker_count,
           marker_reasons_seen
           ));
    end
  endtask

  task automatic test_buffer_full();
    configure(65536);
    u_mem.stall = 1'b1;
    start();
    lane_permille = 1000;
    frame_permille = 0;
    source_on = 1'b1;
    cycles(700);
    source_on = 1'b0;
    cycles(20);
    if (ctl.drop_buffer == 0) fail("no buffer drops with the bus stalled");
    if (ctl.drop_ring != 0) fail("ring drops with an empty ring");
    u_mem.stall = 1'b0;
    cycles(100);
    source_on = 1'b1;
    cycles(200);
    finish_traffic();
    if (!first_marker_seen || first_marker_entry < BUFFER_WORDS
        || first_marker_entry > BUFFER_WORDS + W_FIFO_SLACK) begin
      fail($sformatf("%0d words buffered before the first drop", first_marker_entry));
    end
    if (marker_reasons_seen != 3'b010) fail($sformatf("marker reasons %b", marker_reasons_seen));
    $display("buffer_full: %0d words taken before the first drop, %0d dropped", first_marker_entry,
             ctl.drop_buffer);
  endtask

  task automatic test_moderation_count();
    configure(16384);
    irq_count = 100;
    irq_timeout = '1;
    wb_enable = 1'b1;
    wb_addr = 40'h0F_0000_2000;
    u_mem.aw_ready_percent = 80;
    u_mem.w_ready_percent = 80;
    u_mem.b_latency_max = 100;
    start();
    lane_permille = 150;
    source_on = 1'b1;
    cycles(20000);
    source_on = 1'b0;
    cycles(500);
    if (reports < 20) fail($sformatf("only %0d reports", reports));
    if (min_report_words < 100) fail($sformatf("a report of %0d words", min_report_words));
    $display("moderation_count: %0d reports, smallest %0d words", reports, min_report_words);
    finish_traffic();
  endtask

  task automatic test_moderation_timeout();
    longint unsigned sent_at;
    longint unsigned delay;
    configure(4096);
    irq_count = '1;
    irq_timeout = 500;
    u_mem.b_latency_max = 60;
    start();
    lane_permille  = 1000;
    frame_permille = 0;
    directed_only  = 1'b1;
    for (int round = 0; round < 6; round++) begin
      longint unsigned pulses_before;
      pulses_before = ring_pulses;
      repeat (3 + 2 * round) directed.push_back(make_record(round == 3));
      sent_at   = cycle;
      source_on = 1'b1;
      while (directed.size() != 0 || held_valid) cycles(1);
      source_on = 1'b0;
      while (ring_pulses == pulses_before && cycle - sent_at < 2000) cycles(1);
      delay = cycle - sent_at;
      if (delay < longint'(irq_timeout))
        fail($sformatf("report %0d cycles after the first word", delay));
      if (delay > longint'(irq_timeout) + 120)
        fail($sformatf("report only %0d cycles after the first word", delay));
      $display("moderation_timeout: round %0d reported %0d cycles after the first word", round,
               delay);
      cycles(300);
    end
    if (u_mem.strobe_low_only == 0 || u_mem.strobe_high_only == 0) fail("no partial beats");
    finish_traffic();
  endtask

  task automatic test_writeback();
    configure(8192);
    wb_enable = 1'b1;
    irq_count = 48;
    u_mem.b_latency_max = 200;
    start();
    lane_permille = 400;
    source_on = 1'b1;
    cycles(15000);
    finish_traffic();
    if (ring_pulses < 20) fail($sformatf("only %0d RING interrupts", ring_pulses));
  endtask

  // Bus error: a frame start ends block 0 and begins block 1, and block 1 fails
  task automatic test_bus_error_split();
    longint unsigned max_wr;
    configure(2048);
    irq_count = 1;
    host_on = 1'b0;
    report_checks = 1'b0;
    u_mem.fail_addr.push_back(ring_base + 256);
    u_mem.fail_resp = RESP_SLVERR;
    repeat (31) directed.push_back(make_record(1'b0));
    directed.push_back(make_record(1'b1));
    repeat (40) directed.push_back(make_record(1'b0));
    start();
    lane_permille = 1000;
    frame_permille = 0;
    directed_only = 1'b1;
    source_on = 1'b1;
    max_wr = 0;
    while (error_pulses == 0 && cycle < 5000) begin
      cycles(1);
      if (ctl.ring_wr > max_wr) max_wr = ctl.ring_wr;
    end
    source_on = 1'b0;
    if (error_pulses == 0) fail("no error after SLVERR");
    for (int wait_cycle = 0; wait_cycle < 400; wait_cycle++) begin
      cycles(1);
      if (ctl.ring_wr > max_wr) max_wr = ctl.ring_wr;
    end
    if (max_wr != 31 * 8)
      fail($sformatf("RING_WR reached %0d in the error state, expected %0d", max_wr, 31 * 8));
    if (!ctl.error || ctl.error_resp != RESP_SLVERR || ctl.error_addr != ring_base + 256) begin
      fail($sformatf("DMA_ERR %0d resp %0d ERR_ADDR %h", ctl.error, ctl.error_resp, ctl.error_addr
           ));
    end
    if (!ctl.idle) fail("not idle with every B back");
    directed_only = 1'b0;
    clear_error();
    host_on   = 1'b1;
    host_wake = 1'b1;
    source_on = 1'b1;
    cycles(200);
    finish_traffic();
    if (bus_marker_entry != 31)
      fail($sformatf("bus-error marker at entry %0d, expected 31", bus_marker_entry));
    if (bus_markers != 1 || ctl.drop_bus == 0)
      fail($sformatf("%0d bus markers, DROP_BUS %0d", bus_markers, ctl.drop_bus));
  endtask

  // Bus error on the burst that holds a drop marker, with DMA_ERR cleared at once: the
  // marker's count moves into the bus-error marker written in its place
  task automatic test_bus_error_marker();
    configure(512);
    irq_count = 1;
    irq_timeout = 50;
    host_on = 1'b0;
    report_checks = 1'b0;
    repeat (62) directed.push_back(make_record(1'b0));
    directed.push_back(make_record(1'b1));
    repeat (37) directed.push_back(make_record(1'b0));
    u_mem.fail_addr.push_back(ring_base + 31 * 16);
    start();
    lane_permille = 1000;
    directed_only = 1'b1;
    source_on = 1'b1;
    while (directed.size() != 0 || held_valid) cycles(1);
    source_on = 1'b0;
    cycles(200);
    host_on   = 1'b1;
    host_wake = 1'b1;
    while (error_pulses == 0 && cycle < 5000) cycles(1);
    if (error_pulses == 0) fail("no error after SLVERR");
    clear_error();
    while (ctl.error && cycle < 6000) cycles(1);
    repeat (10) directed.push_back(make_record(1'b0));
    finish_traffic();
    if (bus_marker_entry != 63)
      fail($sformatf("bus-error marker at entry %0d, expected 63", bus_marker_entry));
    if (lost_records != 38 || marker_count != 2 || marker_reasons_seen != 3'b101) begin
      fail($sformatf(
           "markers: %0d lost, %0d markers, reasons %b",
           lost_records,
           marker_count,
           marker_reasons_seen
           ));
    end
    if (ctl.drop_ring != 38 || ctl.drop_bus != 0) begin
      fail($sformatf("DROP_RING %0d DROP_BUS %0d", ctl.drop_ring, ctl.drop_bus));
    end
  endtask

  // Bus error in mid-stream, RUN = 0 must go idle, then resume without reset
  task automatic test_bus_error_drain();
    configure(8192);
    irq_count = 32;
    report_checks = 1'b0;
    u_mem.b_latency_min = 100;
    u_mem.b_latency_max = 150;
    u_mem.aw_ready_percent = 70;
    u_mem.w_ready_percent = 70;
    u_mem.write_failed_data = 1'b1;
    u_mem.fail_addr.push_back(ring_base + 256 * 9);
    u_mem.fail_addr.push_back(ring_base + 256 * 10);
    start();
    lane_permille = 500;
    source_on = 1'b1;
    while (error_pulses == 0 && cycle < 20000) cycles(1);
    if (error_pulses == 0) fail("no error after SLVERR");
    cycles(30);
    run = 1'b0;
    source_on = 1'b0;
    wait_idle("error state with RUN = 0");
    if (!ctl.error || ctl.error_addr != ring_base + 256 * 9)
      fail($sformatf("ERR_ADDR %h", ctl.error_addr));
    if (longint'(ctl.ring_wr) / 8 > 9 * 32)
      fail($sformatf("RING_WR %0d past the failing burst", ctl.ring_wr));
    if (error_pulses != 1) fail($sformatf("%0d DMA_ERROR pulses", error_pulses));
    cycles(100);
    run = 1'b1;
    clear_error();
    source_on = 1'b1;
    cycles(8000);
    finish_traffic();
    if (bus_markers != 1 || ctl.drop_bus == 0)
      fail($sformatf("%0d bus markers, DROP_BUS %0d", bus_markers, ctl.drop_bus));
  endtask

  task automatic test_run_drain();
    configure(32768);
    irq_count = 1000;
    irq_timeout = '1;
    u_mem.b_latency_max = 300;
    start();
    lane_permille = 500;
    source_on = 1'b1;
    cycles(3000);
    source_on = 1'b0;
    cycles(2);
    run = 1'b0;
    wait_idle("RUN = 0");
    if (longint'(ctl.ring_wr) / 8 != sent_words) begin
      fail($sformatf("RING_WR %0d after the drain, %0d words sent", ctl.ring_wr / 8, sent_words));
    end
    finish_traffic();
  endtask

  // RUN = 1 again a few cycles after RUN = 0, before any B of the run is back. Each fall owes
  // one report once the run's last B is in, with RING_WR at the run's end. With WB_EN clear
  // nothing holds a report back, so two short runs ended back to back get one report each.
  task automatic send_run(input int records, input int gap);
    repeat (records) directed.push_back(make_record($urandom_range(999) < 100));
    source_on = 1'b1;
    while (directed.size() != 0 || held_valid) cycles(1);
    source_on = 1'b0;
    run = 1'b0;
    cycles(gap);
    run = 1'b1;
  endtask

  task automatic wait_run_report(input longint unsigned pulses_before,
                                 input longint unsigned run_words, input string what);
    longint unsigned waited;
    longint unsigned bound;
    bound  = longint'(u_mem.b_latency_max) * (wb_enable ? 2 : 1) + 60;
    waited = 0;
    while (ring_pulses == pulses_before && waited < bound) begin
      cycles(1);
      waited++;
    end
    if (ring_pulses == pulses_before) begin
      fail($sformatf("%s: no report %0d cycles after RUN = 0", what, bound));
    end else if (longint'(pulse_ring_wr) / 8 != run_words % ring_words()) begin
      fail($sformatf(
           "%s: RING_WR %0d at the report, the run ends at %0d",
           what,
           pulse_ring_wr / 8,
           run_words % ring_words()
           ));
    end
  endtask

  task automatic test_run_restart(input bit writeback);
    longint unsigned pulses_before;
    longint unsigned first_end;
    int unsigned falls;
    configure(8192);
    wb_enable = writeback;
    irq_count = '1;
    irq_timeout = '1;
    host_delay_max = 4;
    host_partial = 1'b0;
    u_mem.b_latency_min = 40;
    u_mem.b_latency_max = 120;
    start();
    lane_permille = 1000;
    frame_permille = 100;
    directed_only = 1'b1;
    falls = 0;
    cycles(20);
    for (int round = 0; round < 24; round++) begin
      pulses_before = ring_pulses;
      send_run($urandom_range(1, 40), $urandom_range(1, 10));
      falls++;
      if (!writeback && round % 3 == 2) begin
        // A second short run that ends while the first run's bursts still wait for their B
        first_end = sent_words;
        send_run($urandom_range(1, 6), $urandom_range(1, 4));
        falls++;
        wait_run_report(pulses_before, first_end, $sformatf("round %0d, first run", round));
        pulses_before = ring_pulses;
      end
      wait_run_report(pulses_before, sent_words, $sformatf("round %0d", round));
      cycles(2 * u_mem.b_latency_max + 20);
      if (ring_pulses != pulses_before + 1) begin
        fail($sformatf("round %0d: %0d reports for one RUN = 0", round, ring_pulses - pulses_before
             ));
      end
    end
    if (ring_pulses != falls)
      fail($sformatf("%0d reports for %0d RUN = 0 writes", ring_pulses, falls));
    if (ctl.drop_ring != 0 || ctl.drop_buffer != 0) fail("records dropped");
    $display("%s: %0d RUN = 0 writes, %0d reports", test_name, falls, ring_pulses);
    finish_traffic();
  endtask

  // Sustained two words per cycle, then the mean rate, AXI accepting 60 % and 1 us responses
  task automatic test_rate(input int peak_cycles, input int mean_cycles, input bit stall_phase,
                           input bit writeback);
    longint unsigned start_cycle;
    longint unsigned start_words;
    configure(65536);
    wb_enable = writeback;
    u_mem.aw_ready_percent = 60;
    u_mem.w_ready_percent = 60;
    u_mem.b_latency_min = 384;
    u_mem.b_latency_max = 384;
    host_delay_max = 50;
    start();
    frame_permille = 5;
    lane_permille = 1000;
    source_on = 1'b1;
    cycles(peak_cycles);
    lane_permille = 420;
    start_cycle   = cycle;
    start_words   = sent_words;
    cycles(mean_cycles / 2);
    if (stall_phase) begin
      u_mem.stall = 1'b1;
      cycles(768);
      u_mem.stall = 1'b0;
    end
    cycles(mean_cycles / 2);
    $display("rate: %0d words in %0d cycles after the peak, %0.3f words per cycle",
             sent_words - start_words, cycle - start_cycle,
             real'(sent_words - start_words) / real'(cycle - start_cycle));
    finish_traffic();
    if (ctl.drop_ring + ctl.drop_buffer + ctl.drop_bus != 0) begin
      fail($sformatf(
           "records lost: ring %0d buffer %0d bus %0d", ctl.drop_ring, ctl.drop_buffer, ctl.drop_bus
           ));
    end
  endtask

  // Reset in mid-traffic; records and AXI ready in the first cycle after it
  task automatic test_reset();
    int reset_cycles;
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 3;
    configure(8192);
    u_mem.aw_ready_percent = 70;
    u_mem.w_ready_percent = 70;
    u_mem.b_latency_max = 300;
    start();
    lane_permille = 600;
    source_on = 1'b1;
    cycles(3000);
    if (axi.awvalid == 1'b0) begin
      while (!axi.awvalid) cycles(1);
    end
    run = 1'b0;
    report_count_checks = 1'b0;
    reset_dut(reset_cycles);
    for (longint unsigned entry = 0; entry < ring_words(); entry++)
      u_mem.forget_word(entry_addr(entry));
    lost_records = 0;
    consumed_records = 0;
    ring_drop_pulses = 0;
    buffer_drop_pulses = 0;
    first_marker_seen = 1'b0;
    if (u_mem.first_cycle_handshakes != 0) fail("AXI handshake in the first cycle after reset");
    cycles(12);
    run = 1'b1;
    cycles(5000);
    finish_traffic();
    // A reset of one or two cycles may lose no record here, and then no
    // marker is owed; the accounting of every record sent still holds
    if (reset_cycles >= 3 && marker_count == 0) begin
      fail("records in the first cycles after reset were not marked");
    end
  endtask

  // Bursts of n words at the full rate, without frame starts
  task automatic send_block_words(input int words);
    repeat (words) directed.push_back(make_record(1'b0));
    lane_permille = 1000;
    frame_permille = 0;
    directed_only = 1'b1;
    source_on = 1'b1;
  endtask

  task automatic wait_error(input int bound);
    int count;
    count = 0;
    while (error_pulses == 0 && count < bound) begin
      cycles(1);
      count++;
    end
    if (error_pulses == 0) fail("no error after SLVERR");
  endtask

  // A report's writeback is issued, then an earlier data burst fails, so the writeback's B
  // comes back in the error state and must still set the RING cause
  task automatic test_wb_error_state();
    longint unsigned watch_before;
    configure_error(32, 100, 256);
    wb_enable = 1'b1;
    wb_addr   = 40'h0F_0000_2000;
    start();
    send_block_words(200);
    wait_error(5000);
    watch_before = u_mem.watch_responses;
    cycles(400);
    if (!ctl.error || !ctl.idle) fail("not idle in the error state with every B back");
    if (u_mem.watch_responses == watch_before)
      fail("case not reached: no writeback response in the error state");
    if (pulses_in_error == 0) fail("no RING interrupt for the writeback B in the error state");
    clear_error();
    finish_traffic();
    $display("wb_error_state: %0d RING interrupts, %0d in the error state, %0d writebacks",
             ring_pulses, pulses_in_error, u_mem.watch_responses);
  endtask

  // The writeback's own B is SLVERR: RING and DMA_ERROR are both set, ERR_ADDR is WB_ADDR
  task automatic test_wb_own_error();
    configure(4096);
    wb_enable = 1'b1;
    wb_addr = 40'h0F_0000_2008;
    irq_count = 32;
    irq_timeout = '1;
    report_checks = 1'b0;
    u_mem.b_latency_min = 20;
    u_mem.b_latency_max = 20;
    u_mem.fail_addr.push_back({wb_addr[39:3], 3'b000});
    start();
    send_block_words(200);
    wait_error(5000);
    cycles(300);
    if (!ctl.error || ctl.error_resp != RESP_SLVERR || ctl.error_addr != {wb_addr[39:3], 3'b000}) begin
      fail($sformatf("DMA_ERR %0d resp %0d ERR_ADDR %h", ctl.error, ctl.error_resp, ctl.error_addr
           ));
    end
    if (u_mem.watch_errors != 1) fail($sformatf("%0d failed writebacks", u_mem.watch_errors));
    if (pulses_in_error != 1)
      fail($sformatf("%0d RING interrupts in the error state, expected 1", pulses_in_error));
    if (ring_pulses != u_mem.watch_responses) begin
      fail($sformatf(
           "%0d RING interrupts for %0d writeback responses", ring_pulses, u_mem.watch_responses));
    end
    clear_error();
    finish_traffic();
    if (bus_markers != 1) fail($sformatf("%0d bus-error markers", bus_markers));
  endtask

  // A report is made while AW is held by a stalled burst, and an earlier burst fails before the
  // writeback can go out: the writeback is owed and goes out after the release. With WB_EN
  // cleared in the error state it turns into a RING interrupt at the release and no write.
  task automatic test_wb_deferred(input bit disable_wb);
    longint unsigned reported_wr;
    configure_error(32, 60, 256);
    wb_enable = 1'b1;
    wb_addr   = 40'h0F_0000_2000;
    start();
    send_block_words(160);
    while (u_mem.aw_count < 2 && cycle < 5000) cycles(1);
    u_mem.aw_ready_percent = 0;
    wait_error(5000);
    if (u_mem.aw_count != 2 || ctl.ring_wr == 0 || u_mem.watch_responses != 0) begin
      fail($sformatf(
           "case not reached: %0d AWs, RING_WR %0d, %0d writebacks at the error",
           u_mem.aw_count,
           ctl.ring_wr,
           u_mem.watch_responses
           ));
    end
    reported_wr = ctl.ring_wr;
    cycles(100);
    u_mem.aw_ready_percent = 100;
    cycles(300);
    if (!ctl.error || !ctl.idle) fail("not idle in the error state with every B back");
    if (disable_wb) begin
      run = 1'b0;
      cycles(2);
      wb_enable = 1'b0;
      cycles(2);
    end
    clear_error();
    wait_released("deferred writeback");
    cycles(200);
    if (!disable_wb && u_mem.watch_responses == 0)
      fail("the owed writeback was not written after the release");
    if (disable_wb && (u_mem.watch_responses != 0 || ring_pulses != 1)) begin
      fail($sformatf(
           "WB_EN cleared: %0d writebacks, %0d RING interrupts", u_mem.watch_responses, ring_pulses
           ));
    end
    run = 1'b1;
    finish_traffic();
    $display("wb_deferred: RING_WR %0d at the error, %0d reports, %0d RING interrupts",
             reported_wr / 8, reports, ring_pulses);
  endtask

  // Completed words wait for a report (or only the drop marker does) when DMA_ERR is cleared
  // with RUN = 1, and IDLE must stay clear from the release on
  task automatic test_idle_release(input bit words_waiting);
    configure_error(words_waiting ? 16'hFFFF : 16'd1, 30, 3 * 256);
    start();
    send_block_words(200);
    wait_error(5000);
    cycles(300);
    if (!ctl.error || !ctl.idle) fail("not idle in the error state with every B back");
    if (words_waiting && ctl.ring_wr != 0) fail("words reported before the release");
    if (!words_waiting && ctl.ring_wr != 3 * 256 / 8 * 8)
      fail($sformatf("RING_WR %0d before the release, expected %0d", ctl.ring_wr / 8, 96));
    clear_error();
    for (int step = 0; step < 40; step++) cycles(1);
    finish_traffic();
    $display("idle_release: %0d IDLE violations", idle_violations);
  endtask

  // Single records reach an idle DMA, with RUN = 1 and just after RUN = 0
  task automatic test_idle_record();
    configure(4096);
    irq_count   = 1;
    irq_timeout = 20;
    start();
    cycles(50);
    for (int round = 0; round < 6; round++) begin
      wait_idle("between records");
      cycles(10);
      if (round % 2 == 1) run = 1'b0;
      directed.push_back(make_record(1'b0));
      lane_permille = 1000;
      directed_only = 1'b1;
      source_on = 1'b1;
      while (directed.size() != 0 || held_valid) cycles(1);
      source_on = 1'b0;
      cycles(100);
      run = 1'b1;
    end
    finish_traffic();
    $display("idle_record: %0d IDLE violations", idle_violations);
  endtask

  // A new ring written while the DMA idles in the error state with completed words unreported.
  // The old ring gets its report after the release, then the new ring starts with the marker.
  task automatic test_ring_change_error();
    longint unsigned pulses_before;
    longint unsigned max_wr;
    logic [63:0] word;
    configure_error(16'hFFFF, 30, 3 * 256);
    host_on = 1'b0;
    start();
    send_block_words(200);
    wait_error(5000);
    while (directed.size() != 0 || held_valid) cycles(1);
    source_on = 1'b0;
    run = 1'b0;
    wait_idle("error state with RUN = 0");
    if (!ctl.error || ctl.ring_wr != 0)
      fail($sformatf("RING_WR %0d in the error state", ctl.ring_wr));
    pulses_before = ring_pulses;
    ring_base = ring_base + 40'h10_0000;
    cycles(20);
    if (!ctl.error || ctl.ring_wr != 0) fail("the ring changed in the error state");
    clear_error();
    max_wr = 0;
    for (int step = 0; step < 200; step++) begin
      cycles(1);
      if (ctl.ring_wr > max_wr) max_wr = ctl.ring_wr;
    end
    if (max_wr != 3 * 256 || ring_pulses != pulses_before + 1) begin
      fail($sformatf(
           "old ring reported to %0d with %0d interrupts, expected %0d and 1",
           max_wr,
           ring_pulses - pulses_before,
           3 * 256
           ));
    end
    if (ctl.ring_wr != 0 || !ctl.idle) fail("the new ring was not taken after the report");
    run = 1'b1;
    cycles(200);
    run = 1'b0;
    wait_idle("new ring");
    if (!u_mem.read_word(
            entry_addr(0), word
        ) || word[63:60] != REC_CODE_DROP || !word[56+DROP_BUS_ERROR]) begin
      fail($sformatf("new ring entry 0 holds %h, expected the bus-error marker", word));
    end
    expected.delete();
  endtask

  // Records keep arriving with RUN = 1 in the error state and are dropped; IDLE stays set
  task automatic test_idle_error_records();
    int unsigned idle_reads;
    configure(4096);
    irq_count = 32;
    report_checks = 1'b0;
    u_mem.b_latency_min = 30;
    u_mem.b_latency_max = 30;
    u_mem.fail_addr.push_back(ring_base + 2 * 256);
    start();
    lane_permille = 400;
    frame_permille = 20;
    source_on = 1'b1;
    wait_error(5000);
    while (cycle <= bus_active_cycle + ERROR_IDLE_BOUND) cycles(1);
    idle_reads = 0;
    for (int step = 0; step < 500; step++) begin
      cycles(1);
      if (ctl.idle) idle_reads++;
    end
    if (idle_reads != 500)
      fail($sformatf("IDLE set in %0d of 500 cycles in the error state", idle_reads));
    if (ctl.drop_bus == 0) fail("no records dropped in the error state");
    clear_error();
    finish_traffic();
  endtask

  initial begin
    rst_n = 1'b0;
    errors = 0;
    cycle = 0;
    run = 1'b0;
    ring_bytes = 0;
    ring_base = '0;
    wb_enable = 1'b0;
    wb_addr = '0;
    irq_count = '0;
    irq_timeout = '0;
    error_clear = 1'b0;
    source_on = 1'b0;
    host_on = 1'b0;
    host_delay_max = 0;
    host_partial = 1'b0;
    report_checks = 1'b0;
    held_valid = 1'b0;
    marker_reasons_seen = '0;
    auto_clear = 1'b0;
    host_restart = 1'b0;
    idle_checks = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "pack";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    case (test_name)
      "pack": test_pack();
      "ring_full": test_ring_full();
      "buffer_full": test_buffer_full();
      "moderation_count": test_moderation_count();
      "moderation_timeout": test_moderation_timeout();
      "writeback": test_writeback();
      "bus_error_split": test_bus_error_split();
      "bus_error_drain": test_bus_error_drain();
      "bus_error_marker": test_bus_error_marker();
      "run_drain": test_run_drain();
      "run_restart": test_run_restart(1'b0);
      "run_restart_wb": test_run_restart(1'b1);
      "peak_rate": test_rate(800, 20000, 1'b0, 1'b1);
      "mean_rate": test_rate(0, 60000, 1'b1, 1'b0);
      "reset": test_reset();
      "random": test_random(8);
      "wb_error_state": test_wb_error_state();
      "wb_own_error": test_wb_own_error();
      "wb_deferred": test_wb_deferred(1'b0);
      "wb_deferred_disable": test_wb_deferred(1'b1);
      "idle_release_words": test_idle_release(1'b1);
      "idle_release_marker": test_idle_release(1'b0);
      "idle_record": test_idle_record();
      "ring_change_error": test_ring_change_error();
      "idle_error_records": test_idle_error_records();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    if (!wb_enable && u_mem.mem.exists({24'h0, wb_addr[39:3], 3'b000})) begin
      fail("writeback address written with WB_EN clear");
    end
    $display("%s: %0d records read, %0d lost in markers, %0d cycles", test_name, consumed_records,
             lost_records, cycle);
    if (errors != 0) $fatal(1, "TEST FAILED: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
