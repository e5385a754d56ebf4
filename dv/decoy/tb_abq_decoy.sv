// Decoy counters testbench: a slot-map-like record stream in, a sifting tap
// and frame sync's verdicts beside it, and every output record and result
// checked against the specification's rules worked out here
module tb_abq_decoy #(
    parameter int unsigned FRAME_COUNT_W = 16,
    parameter int unsigned COUNT_W = 32
);
  import abq_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 3000000;

  // The sifting tap trails the unit's output by three cycles, and the unit's
  // own delay makes up the six cycles from its output to the judge
  localparam int unsigned TAP_LATENCY = 3;
  localparam int unsigned TAP_DELAY = 6 - TAP_LATENCY;
  localparam int unsigned VERDICT_LATENCY = 5;

  // Cycles of the specification, counted from the frame start at the input
  localparam int unsigned CLOSING_CYCLE = 10;
  localparam int unsigned RESULT_CYCLE = 11;

  localparam longint unsigned FRAME_LIMIT = (64'd1 << FRAME_COUNT_W) - 1;
  localparam longint unsigned COUNT_MAX = (64'd1 << COUNT_W) - 1;
  localparam int unsigned TABLE_WORDS = DECOY_TABLE_DEPTH / DECOY_ENTRIES_PER_WORD;
  localparam int unsigned TRACK_LIMIT = 255;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;
  longint reset_end = 0;

  abq_record_if in_rec ();
  abq_record_if out_rec ();
  abq_decoy_tap_if tap ();
  abq_fsync_verdict_if judged ();
  abq_decoy_ctl_if ctl ();

  abq_decoy #(
      .FRAME_COUNT_W(FRAME_COUNT_W),
      .COUNT_W      (COUNT_W),
      .TAP_DELAY    (TAP_DELAY)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .in     (in_rec),
      .out    (out_rec),
      .tap    (tap),
      .verdict(judged),
      .ctl    (ctl)
  );

  always #1.302 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  int errors = 0;
  string test_name;

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endfunction

  // ---------------------------------------------------------------------
  // Stimulus: runs of frames, each frame with its records and groups
  // ---------------------------------------------------------------------

  typedef struct {
    int unsigned input_id;
    int unsigned slot;
    bit covered;
    bit unlocked;
  } rec_s;

  typedef struct {
    int unsigned class_id;
    bit basis;
    int unsigned kind;
  } group_s;

  localparam int unsigned KIND_EVENT = 0;
  localparam int unsigned KIND_SQUASHED = 1;
  localparam int unsigned KIND_DROPPED = 2;

  class frame_c;
    longint unsigned number;
    decoy_cfg_t cfg;
    bit reconfig;
    bit restart;
    bit realign;
    bit unlocked;
    rec_s recs[$];
    group_s groups[$];
  endclass

  class run_c;
    rec_s early[$];
    group_s early_groups[$];
    frame_c frames[$];
    int unsigned gap;
  endclass

  class segment_c;
    group_s groups[$];
  endclass

  typedef struct {
    longint unsigned first;
    longint unsigned next;
    bit good;
  } verdict_s;

  run_c runs[$];
  verdict_s verdicts[$];

  // Stimulus shape
  int unsigned slot_range = 4096;
  int unsigned idle_percent = 30;
  int unsigned uncovered_percent = 0;

  logic [DECOY_CLASS_W-1:0] table_model[DECOY_TABLE_DEPTH];

  function automatic decoy_cfg_t make_cfg(bit enable, bit qualify, int unsigned frames);
    decoy_cfg_t cfg;
    cfg.enable  = enable;
    cfg.qualify = qualify;
    cfg.frames  = DECOY_FRAMES_W'(frames);
    return cfg;
  endfunction

  function automatic rec_s random_rec();
    rec_s r;
    r.input_id = $urandom_range(0, NUM_DATA_INPUTS - 1);
    r.slot = $urandom_range(0, slot_range - 1);
    r.covered = $urandom_range(0, 99) >= uncovered_percent;
    r.unlocked = !r.covered;
    return r;
  endfunction

  function automatic group_s random_group();
    group_s g;
    g.class_id = $urandom_range(0, DECOY_CLASSES - 1);
    g.basis = $urandom_range(0, 1);
    g.kind = $urandom_range(0, 2);
    return g;
  endfunction

  function automatic frame_c make_frame(longint unsigned number, decoy_cfg_t cfg,
                                        int unsigned records, int unsigned groups);
    frame_c f = new();
    f.number = number;
    f.cfg = cfg;
    for (int n = 0; n < records; n++) f.recs.push_back(random_rec());
    for (int n = 0; n < groups; n++) f.groups.push_back(random_group());
    return f;
  endfunction

  // A run of frames first to first + count - 1 under one setting
  function automatic run_c make_run(longint unsigned first, int unsigned count, decoy_cfg_t cfg);
    run_c r = new();
    r.gap = $urandom_range(3, 20);
    for (int n = 0; n < $urandom_range(0, 3); n++) r.early.push_back(random_rec());
    for (int n = 0; n < $urandom_range(0, 2); n++) r.early_groups.push_back(random_group());
    for (int n = 0; n < count; n++) begin
      r.frames.push_back(make_frame(first + n, cfg, $urandom_range(0, 12), $urandom_range(0, 6)));
    end
    return r;
  endfunction

  // Tracking windows of `size` frames from `first` up to `last`, all of one verdict
  function automatic void add_windows(longint unsigned first, longint unsigned last,
                                      int unsigned size, bit good);
    for (longint unsigned start = first; start + size <= last + 1; start += size) begin
      verdicts.push_back('{first: start, next: start + size, good: good});
    end
  endfunction

  function automatic void set_verdict(longint unsigned first, longint unsigned next, bit good);
    foreach (verdicts[n]) begin
      if (verdicts[n].next == next) begin
        verdicts[n].first = first;
        verdicts[n].good  = good;
        return;
      end
    end
    verdicts.push_back('{first: first, next: next, good: good});
  endfunction

  // ---------------------------------------------------------------------
  // Expectation from the specification
  // ---------------------------------------------------------------------

  typedef struct {
    longint unsigned counts[DECOY_COUNTERS];
    longint unsigned frames;
    longint unsigned first;
  } window_s;

  window_s expected[$];
  window_s got[$];
  int unsigned overruns_seen;

  // Decoy window being built
  window_s open_window;

  // Stretch of whole qualified frames that no verdict has taken yet
  longint unsigned stretch_counts[DECOY_COUNTERS];
  longint unsigned stretch_first;
  int unsigned stretch_frames;

  function automatic void close_window();
    if (open_window.frames != 0) expected.push_back(open_window);
    open_window = '{default: 0};
  endfunction

  function automatic void drop_stretch();
    stretch_frames = 0;
    foreach (stretch_counts[n]) stretch_counts[n] = 0;
  endfunction

  function automatic void accept(longint unsigned counts[DECOY_COUNTERS], longint unsigned first,
                                 longint unsigned frames, int unsigned target);
    if (open_window.frames == 0) open_window.first = first;
    open_window.frames += frames;
    for (int n = 0; n < DECOY_COUNTERS; n++) begin
      open_window.counts[n] += counts[n];
      if (open_window.counts[n] > COUNT_MAX) open_window.counts[n] = COUNT_MAX;
    end
    if (open_window.frames >= (target == 0 ? 1 : target)) close_window();
  endfunction

  // The 17 counts of a frame, in the result order
  function automatic void frame_counts(frame_c f, output longint unsigned counts[DECOY_COUNTERS]);
    foreach (counts[n]) counts[n] = 0;
    foreach (f.recs[n]) begin
      if (f.recs[n].covered) counts[DECOY_CNT_DETECT0+table_model[f.recs[n].slot]]++;
      else counts[DECOY_CNT_UNCOVERED]++;
    end
    foreach (f.groups[n]) begin
      group_s g = f.groups[n];
      if (g.kind != KIND_DROPPED) begin
        counts[(g.basis?DECOY_CNT_EVENT_B1_0 : DECOY_CNT_EVENT_B0_0)+g.class_id]++;
      end
      if (g.kind != KIND_EVENT) counts[DECOY_CNT_MULTI0+g.class_id]++;
    end
  endfunction

  function automatic bit frame_whole(frame_c f, frame_c closer,
                                     longint unsigned counts[DECOY_COUNTERS]);
    bit whole;
    whole = f.cfg.enable && !closer.realign && !closer.restart && !f.unlocked && !closer.unlocked;
    foreach (f.recs[n]) if (f.recs[n].unlocked) whole = 0;
    foreach (counts[n]) if (counts[n] >= FRAME_LIMIT) whole = 0;
    return whole;
  endfunction

  function automatic int verdict_for(longint unsigned next);
    foreach (verdicts[n]) if (verdicts[n].next == next) return n;
    return -1;
  endfunction

  // Frame f closed by the frame start of `closer`
  function automatic void judge(frame_c f, frame_c closer);
    longint unsigned counts[DECOY_COUNTERS];
    bit whole;
    int found;
    frame_counts(f, counts);
    whole = frame_whole(f, closer, counts);
    if (!whole) begin
      drop_stretch();
      close_window();
    end else if (!f.cfg.qualify) begin
      if (stretch_frames != 0) begin
        drop_stretch();
        close_window();
      end else begin
        accept(counts, f.number, 1, f.cfg.frames);
        if (closer.reconfig) close_window();
      end
    end else if (stretch_frames == TRACK_LIMIT) begin
      drop_stretch();
      close_window();
    end else begin
      if (stretch_frames == 0) stretch_first = f.number;
      stretch_frames++;
      foreach (counts[n]) stretch_counts[n] += counts[n];
      found = verdict_for(f.number + 1);
      if (found >= 0) begin
        if (verdicts[found].good && verdicts[found].first == stretch_first) begin
          accept(stretch_counts, stretch_first, stretch_frames, f.cfg.frames);
        end else begin
          close_window();
        end
        drop_stretch();
      end
      if (closer.reconfig) begin
        drop_stretch();
        close_window();
      end
    end
  endfunction

  function automatic void model_runs();
    open_window = '{default: 0};
    drop_stretch();
    foreach (runs[r]) begin
      run_c run = runs[r];
      if (run.frames.size() != 0 && run.frames[0].reconfig) close_window();
      for (int n = 0; n + 1 < run.frames.size(); n++) judge(run.frames[n], run.frames[n+1]);
      drop_stretch();
      close_window();
    end
  endfunction

  // ---------------------------------------------------------------------
  // Register side: the table port and the release, as the register file
  // drives them
  // ---------------------------------------------------------------------

  int release_mode = 0;  // 0 after each DONE, 1 never, 2 by plan
  longint release_at[$];
  int release_plan[longint unsigned];

  task automatic table_access(input bit write, input int unsigned addr, input logic [31:0] wdata,
                              output logic [31:0] rdata, input bit check_timing = 1);
    longint started;
    @(negedge clk);
    ctl.table_addr = DECOY_WORD_ADDR_W'(addr);
    ctl.table_write = write;
    ctl.table_wdata = wdata;
    ctl.table_request = 1'b1;
    started = cycle;
    @(negedge clk);
    ctl.table_request = 1'b0;
    while (!ctl.table_ack) @(negedge clk);
    if (check_timing && cycle != started + 1) begin
      fail($sformatf("table access answered after %0d cycles", cycle - started));
    end
    rdata = ctl.table_rdata;
    if (write) begin
      for (int j = 0; j < DECOY_ENTRIES_PER_WORD; j++) begin
        table_model[addr*DECOY_ENTRIES_PER_WORD+j] = wdata[2*j+:2];
      end
    end
  endtask

  task automatic fill_table(int unsigned words);
    logic [31:0] unused;
    for (int unsigned a = 0; a < words; a++) table_access(1, a, $urandom(), unused);
  endtask

  // ---------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------

  decoy_cfg_t held_cfg = DECOY_CFG_RESET;
  logic [FRAME_W-1:0] frame_seen;

  task automatic idle_input();
    in_rec.valid = '0;
    in_rec.frame_start = 1'b0;
    in_rec.restart = 1'b0;
    in_rec.reconfig = 1'b0;
    in_rec.covered = '0;
  endtask

  task automatic drive_records(rec_s recs[$], int unsigned min_cycles, longint unsigned number);
    int unsigned used = 0;
    while (recs.size() != 0 || used < min_cycles) begin
      @(negedge clk);
      idle_input();
      if (recs.size() != 0 && $urandom_range(0, 99) >= idle_percent) begin
        int unsigned lanes = $urandom_range(1, 2);
        for (int lane = 0; lane < lanes && recs.size() != 0; lane++) begin
          rec_s r = recs.pop_front();
          record_flags_t flags;
          flags.in_gate = $urandom_range(0, 1);
          flags.in_marker = $urandom_range(0, 1);
          flags.afterpulse = $urandom_range(0, 1);
          flags.unlocked = r.unlocked;
          in_rec.valid[lane] = 1'b1;
          in_rec.word[lane] = pack_detection(INPUT_W'(r.input_id), flags, PHASE_W'($urandom()),
                                             SLOT_W'(r.slot), FRAME_W'(number));
          in_rec.covered[lane] = r.covered;
          in_rec.mapped_slot[lane] = SLOT_W'($urandom());
        end
      end
      used++;
    end
  endtask

  task automatic drive_frame_start(frame_c f);
    @(negedge clk);
    idle_input();
    in_rec.valid = '1;
    in_rec.frame_start = 1'b1;
    in_rec.word[0] = pack_frame_first(f.realign, f.unlocked, FRAME_W'(f.number));
    in_rec.word[1] = pack_frame_second(SERVO_LOCKED, DCO_W'($urandom()), PHASE_ERR_W'($urandom()));
    in_rec.mapped_slot = '0;
    in_rec.restart = f.restart;
    in_rec.reconfig = f.reconfig;
    in_rec.decoy_cfg = f.cfg;
    held_cfg = f.cfg;
  endtask

  task automatic drive_runs();
    foreach (runs[r]) begin
      run_c run = runs[r];
      @(negedge clk);
      idle_input();
      in_rec.run = 1'b1;
      if (run.frames.size() != 0) in_rec.decoy_cfg = held_cfg;
      drive_records(run.early, 1, run.frames.size() != 0 ? run.frames[0].number - 1 : 0);
      foreach (run.frames[n]) begin
        frame_c f = run.frames[n];
        drive_frame_start(f);
        drive_records(f.recs, f.groups.size() + 4, f.number);
      end
      @(negedge clk);
      idle_input();
      in_rec.run = 1'b0;
      repeat (run.gap) @(negedge clk);
    end
  endtask

  // Tap: frame starts and run ends follow the unit's output, and each
  // segment's groups leave between its opening and closing marks
  segment_c segments[$];
  segment_c current_segment;
  longint tap_marks_fs[$];
  longint tap_marks_end[$];
  longint verdict_due[$];
  verdict_s verdict_pending[$];
  bit out_run_seen;

  function automatic void build_segments();
    segments.delete();
    foreach (runs[r]) begin
      segment_c s = new();
      s.groups = runs[r].early_groups;
      segments.push_back(s);
      foreach (runs[r].frames[n]) begin
        segment_c t = new();
        t.groups = runs[r].frames[n].groups;
        segments.push_back(t);
      end
    end
    current_segment = segments.pop_front();
  endfunction

  function automatic void clear_schedules();
    tap_marks_fs.delete();
    tap_marks_end.delete();
    verdict_due.delete();
    verdict_pending.delete();
    release_at.delete();
    out_run_seen = 0;
  endfunction

  // Observation at the clock edge: inputs and outputs of the ending cycle
  typedef struct {
    logic [LANES-1:0] valid;
    record_t [LANES-1:0] word;
    logic [LANES-1:0][SLOT_W-1:0] mapped_slot;
    logic [LANES-1:0] covered;
    logic [LANES-1:0][DECOY_CLASS_W-1:0] slot_class;
    logic frame_start;
    logic restart;
    logic reconfig;
    logic run;
    sift_cfg_t sift_cfg;
    decoy_cfg_t decoy_cfg;
  } sent_s;

  sent_s history[4];
  int unsigned records_checked;
  int unsigned lookups_checked;

  always @(posedge clk) begin
    if (rst_n) begin
      sent_s now;
      now.valid = in_rec.valid;
      now.word = in_rec.word;
      now.mapped_slot = in_rec.mapped_slot;
      now.covered = in_rec.covered;
      now.frame_start = in_rec.frame_start;
      now.restart = in_rec.restart;
      now.reconfig = in_rec.reconfig;
      now.run = in_rec.run;
      now.sift_cfg = in_rec.sift_cfg;
      now.decoy_cfg = in_rec.decoy_cfg;
      for (int lane = 0; lane < LANES; lane++) begin
        bit data_input;
        data_input = in_rec.word[lane][REC_INPUT_LSB+:INPUT_W] < NUM_DATA_INPUTS;
        now.slot_class[lane] = in_rec.valid[lane] && !in_rec.frame_start && data_input
            && in_rec.decoy_cfg.enable ? table_model[in_rec.word[lane][REC_SLOT_LSB+:SLOT_W]] : '0;
      end
      history[cycle%4] = now;

      // The output two cycles later carries the same, and the class
      if (cycle >= reset_end + 2) begin
        automatic sent_s old = history[(cycle-2)%4];
        if (out_rec.valid != old.valid || out_rec.frame_start != old.frame_start
            || out_rec.restart != old.restart || out_rec.reconfig != old.reconfig
            || out_rec.run != old.run || out_rec.sift_cfg != old.sift_cfg
            || out_rec.decoy_cfg != old.decoy_cfg) begin
          fail("output controls differ from the input two cycles before");
        end
        for (int lane = 0; lane < LANES; lane++) begin
          if (old.valid[lane]) begin
            records_checked++;
            if (out_rec.word[lane] != old.word[lane] || out_rec.covered[lane] != old.covered[lane]
                || out_rec.mapped_slot[lane] != old.mapped_slot[lane]) begin
              fail($sformatf("lane %0d record differs from the input", lane));
            end
            if (out_rec.slot_class[lane] != old.slot_class[lane]) begin
              fail($sformatf(
                   "lane %0d class %0d, expected %0d",
                   lane,
                   out_rec.slot_class[lane],
                   old.slot_class[lane]
                   ));
            end
            if (old.slot_class[lane] != 0 || old.decoy_cfg.enable) lookups_checked++;
          end
        end
      end

      // Verdicts follow the input's frame starts
      if (in_rec.frame_start) begin
        automatic longint unsigned number = in_rec.word[0][FRAME_W-1:0];
        automatic int found = verdict_for(number);
        if (found >= 0) begin
          verdict_due.push_back(cycle + VERDICT_LATENCY);
          verdict_pending.push_back(verdicts[found]);
        end
        if (release_mode == 2 && release_plan.exists(number)) begin
          release_at.push_back(cycle + release_plan[number]);
        end
      end

      // Tap marks follow the output
      if (out_rec.frame_start) tap_marks_fs.push_back(cycle + TAP_LATENCY);
      if (out_run_seen && !out_rec.run) tap_marks_end.push_back(cycle + TAP_LATENCY);
      out_run_seen = out_rec.run;

      // Results
      if (ctl.done_pulse) begin
        automatic window_s w;
        for (int n = 0; n < DECOY_COUNTERS; n++) w.counts[n] = ctl.result_counts[n];
        w.frames = ctl.result_frames;
        w.first  = ctl.result_first;
        got.push_back(w);
        if (release_mode == 0) release_at.push_back(cycle + 2);
      end
      if (ctl.overrun_pulse) overruns_seen++;

    end
  end

  // Tap, verdict and release, driven between edges
  always @(negedge clk) begin
    bit mark_fs;
    bit mark_end;
    int unsigned lanes;
    tap.valid = '0;
    tap.frame_start = 1'b0;
    tap.run_end = 1'b0;
    judged.valid = 1'b0;
    ctl.release_result = 1'b0;
    if (rst_n && current_segment != null) begin
      mark_fs  = tap_marks_fs.size() != 0 && tap_marks_fs[0] == cycle;
      mark_end = tap_marks_end.size() != 0 && tap_marks_end[0] == cycle;
      if (mark_fs) void'(tap_marks_fs.pop_front());
      if (mark_end) void'(tap_marks_end.pop_front());
      lanes = mark_fs || mark_end ? 2 : $urandom_range(1, 2);
      for (int lane = 0; lane < lanes && current_segment.groups.size() != 0; lane++) begin
        automatic group_s g = current_segment.groups.pop_front();
        tap.valid[lane] = 1'b1;
        case (g.kind)
          KIND_EVENT: tap.kind[lane] = tap.TAP_EVENT;
          KIND_SQUASHED: tap.kind[lane] = tap.TAP_SQUASHED;
          default: tap.kind[lane] = tap.TAP_DROPPED;
        endcase
        tap.slot_class[lane] = DECOY_CLASS_W'(g.class_id);
        tap.basis[lane] = g.basis;
      end
      if (mark_fs || mark_end) begin
        if (current_segment.groups.size() != 0) fail("bench: a segment's groups did not fit");
        tap.frame_start = mark_fs;
        tap.run_end = mark_end;
        if (segments.size() != 0) current_segment = segments.pop_front();
        else current_segment = new();
      end
    end
    if (rst_n && verdict_due.size() != 0 && verdict_due[0] == cycle) begin
      automatic verdict_s v = verdict_pending.pop_front();
      void'(verdict_due.pop_front());
      judged.valid = 1'b1;
      judged.verdict = v.good ? VERDICT_GOOD : VERDICT_BAD;
      judged.first = FRAME_W'(v.first);
      judged.next = FRAME_W'(v.next);
    end
    if (rst_n) begin
      foreach (release_at[n]) begin
        if (release_at[n] == cycle) begin
          release_at.delete(n);
          ctl.release_result = 1'b1;
          break;
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Sequences
  // ---------------------------------------------------------------------

  task automatic do_reset(int unsigned length);
    @(negedge clk);
    rst_n = 1'b0;
    idle_input();
    in_rec.run = 1'b0;
    in_rec.decoy_cfg = DECOY_CFG_RESET;
    held_cfg = DECOY_CFG_RESET;
    ctl.table_request = 1'b0;
    clear_schedules();
    repeat (length) @(negedge clk);
    rst_n = 1'b1;
    reset_end = cycle + 1;
  endtask

  task automatic drain();
    repeat (60) @(negedge clk);
  endtask

  task automatic check_results();
    window_s want[$];
    int unsigned lost;
    want = expected;
    lost = 0;
    if (release_mode == 1 && want.size() > 1) begin
      lost = want.size() - 1;
      want = want[0:0];
    end
    if (got.size() != want.size()) begin
      fail($sformatf("%0d results, expected %0d", got.size(), want.size()));
    end
    for (int n = 0; n < got.size() && n < want.size(); n++) begin
      if (got[n].frames != want[n].frames || got[n].first != want[n].first) begin
        fail($sformatf(
             "result %0d: frames %0d from %0d, expected %0d from %0d",
             n,
             got[n].frames,
             got[n].first,
             want[n].frames,
             want[n].first
             ));
      end
      for (int k = 0; k < DECOY_COUNTERS; k++) begin
        if (got[n].counts[k] != want[n].counts[k]) begin
          fail($sformatf(
               "result %0d count %0d: %0d, expected %0d", n, k, got[n].counts[k], want[n].counts[k]
               ));
        end
      end
    end
    if (overruns_seen != lost || ctl.overrun != lost) begin
      fail($sformatf("%0d overruns (register %0d), expected %0d", overruns_seen, ctl.overrun, lost
           ));
    end
    $display("FIGURE results %0d overruns %0d records %0d lookups %0d", got.size(), overruns_seen,
             records_checked, lookups_checked);
  endtask

  // Run the script against the model from a clean state
  task automatic play();
    expected.delete();
    got.delete();
    overruns_seen = 0;
    model_runs();
    build_segments();
    drive_runs();
    drain();
    check_results();
  endtask

  // ---------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------

  task automatic test_passthrough();
    decoy_cfg_t off = make_cfg(0, 1, 1);
    longint unsigned number = 40;
    fill_table(64);
    for (int r = 0; r < 4; r++) begin
      runs.push_back(make_run(number, $urandom_range(3, 10), off));
      number += runs[r].frames.size() + $urandom_range(0, 3);
    end
    play();
    if (got.size() != 0) fail("a result with the counters disabled");
  endtask

  task automatic test_table();
    logic [31:0] words[int unsigned];
    logic [31:0] rdata;
    decoy_cfg_t on = make_cfg(1, 0, 2);
    run_c run;
    for (int n = 0; n < 300; n++) begin
      int unsigned a = n < 20 ? TABLE_WORDS - 1 - n : $urandom_range(0, TABLE_WORDS - 1);
      words[a] = $urandom();
      table_access(1, a, words[a], rdata);
    end
    foreach (words[a]) begin
      table_access(0, a, 0, rdata);
      if (rdata != words[a])
        fail($sformatf("table word %0d read %h, wrote %h", a, rdata, words[a]));
    end
    // Last write right before the enable: the first frame must see it
    slot_range = DECOY_TABLE_DEPTH;
    table_access(1, TABLE_WORDS - 1, $urandom(), rdata);
    run = make_run(7, 6, on);
    foreach (run.frames[n]) begin
      run.frames[n].recs.delete();
      for (int k = 0; k < 24; k++) begin
        rec_s r = random_rec();
        if (k < 8) r.slot = DECOY_TABLE_DEPTH - 1 - k;
        run.frames[n].recs.push_back(r);
      end
    end
    runs.push_back(run);
    play();
  endtask

  task automatic test_frames();
    fill_table(256);
    runs.push_back(make_run(100, 10, make_cfg(1, 0, 3)));
    runs.push_back(make_run(120, 6, make_cfg(1, 0, 1)));
    runs.push_back(make_run(130, 12, make_cfg(1, 0, 4)));
    // A change of FRAMES at frame 135 closes the window there
    for (int n = 5; n < 12; n++) begin
      runs[2].frames[n].cfg = make_cfg(1, 0, 2);
    end
    runs[2].frames[5].reconfig = 1;
    // And a commit of another register at frame 139
    runs[2].frames[9].reconfig = 1;
    // FRAMES 0 acts as 1
    runs.push_back(make_run(150, 4, make_cfg(1, 0, 0)));
    play();
  endtask

  task automatic test_discards();
    run_c run;
    fill_table(256);
    uncovered_percent = 0;
    run = make_run(1000, 24, make_cfg(1, 0, 4));
    run.frames[3].realign = 1;
    run.frames[6].restart = 1;
    run.frames[7].recs[0].unlocked = 1;
    run.frames[9].unlocked = 1;
    run.frames[12].unlocked = 1;
    for (int n = 14; n < 15; n++) run.frames[n].cfg = make_cfg(0, 0, 4);
    run.frames[14].reconfig = 1;
    run.frames[15].reconfig = 1;
    run.frames[17].recs[0].covered = 0;
    run.frames[17].recs[0].unlocked = 1;
    foreach (run.frames[n])
      if (run.frames[n].recs.size() == 0) run.frames[n].recs.push_back(random_rec());
    run.frames[7].recs[0].unlocked  = 1;
    run.frames[17].recs[0].covered  = 0;
    run.frames[17].recs[0].unlocked = 1;
    runs.push_back(run);
    play();
  endtask

  task automatic test_qualify();
    run_c run;
    fill_table(256);
    run = make_run(2000, 40, make_cfg(1, 1, 4));
    add_windows(2000, 2039, 3, 1);
    set_verdict(2006, 2009, 0);
    set_verdict(2012, 2015, 0);
    // Misaligned: names 2016 to 2018, and the stretch began at 2015
    set_verdict(2016, 2018, 1);
    // Missing verdict for 2021 to 2023, then a good one
    verdicts = verdicts.find(v) with (v.next != 2024);
    // A discarded frame inside a window
    run.frames[28].realign = 1;
    // A configuration change inside a window, and one at a window's edge
    run.frames[32].reconfig = 1;
    run.frames[36].reconfig = 1;
    runs.push_back(run);

    // Frame sync not locked for 260 frames, then one good window
    run = make_run(3000, 270, make_cfg(1, 1, 2));
    foreach (run.frames[n]) begin
      while (run.frames[n].recs.size() > 2) void'(run.frames[n].recs.pop_back());
      run.frames[n].groups.delete();
    end
    set_verdict(3256, 3259, 1);
    set_verdict(3259, 3262, 1);
    runs.push_back(run);

    // QUALIFY cleared by a commit in mid-run
    run = make_run(4000, 12, make_cfg(1, 1, 3));
    for (int n = 6; n < 12; n++) run.frames[n].cfg = make_cfg(1, 0, 3);
    run.frames[6].reconfig = 1;
    add_windows(4000, 4005, 2, 1);
    runs.push_back(run);
    play();
  endtask

  task automatic test_run_pulse();
    run_c bare;
    fill_table(256);
    // Frames 200 and 201 accepted, RUN = 0 during 202, and the new run
    // starts with records that belong to no frame
    runs.push_back(make_run(200, 3, make_cfg(1, 0, 8)));
    runs[0].gap = 2;
    runs.push_back(make_run(203, 6, make_cfg(1, 0, 8)));
    runs[1].early.push_back(random_rec());
    runs[1].early_groups.push_back(random_group());
    // A run with no frame start at all
    bare = new();
    bare.early.push_back(random_rec());
    bare.gap = 5;
    runs.push_back(bare);
    runs.push_back(make_run(300, 5, make_cfg(1, 1, 2)));
    add_windows(300, 304, 2, 1);
    play();
  endtask

  task automatic test_slip_example();
    run_c run;
    fill_table(256);
    run = make_run(100, 7, make_cfg(1, 0, 3));
    run.frames[2].realign = 1;
    runs.push_back(run);
    run = make_run(500, 13, make_cfg(1, 1, 3));
    add_windows(500, 511, 3, 1);
    set_verdict(503, 506, 0);
    run.frames[6].realign = 1;
    runs.push_back(run);
    play();
  endtask

  task automatic test_overrun();
    fill_table(256);
    release_mode = 1;
    runs.push_back(make_run(10, 12, make_cfg(1, 0, 2)));
    play();
    if (!ctl.result_held) fail("no result held");
  endtask

  // The closing cycle of the window closed by frame N's start is that
  // frame start's input cycle plus CLOSING_CYCLE
  longint fs_cycle[longint unsigned];

  always @(posedge clk) begin
    if (rst_n && in_rec.frame_start) fs_cycle[in_rec.word[0][FRAME_W-1:0]] = cycle;
  end

  task automatic wait_until(longint when);
    while (cycle < when) @(negedge clk);
  endtask

  task automatic test_release_timing();
    longint k;
    fill_table(256);
    release_mode = 2;
    // One frame per window: frame N's window closes at frame N + 1's start
    runs.push_back(make_run(10, 8, make_cfg(1, 0, 1)));
    // A release with nothing held changes nothing
    release_plan[11] = 2;
    // A release acting in the closing cycle of window 11
    release_plan[12] = CLOSING_CYCLE;
    // One cycle late for window 12: it is lost, and the release frees 11
    release_plan[13] = CLOSING_CYCLE + 1;
    // Window 13 is taken and freed, 14 is taken and held, 15 and 16 are lost
    release_plan[14] = RESULT_CYCLE + 2;
    expected.delete();
    got.delete();
    overruns_seen = 0;
    model_runs();
    build_segments();
    fork
      drive_runs();
      begin
        wait (fs_cycle.exists(11));
        k = fs_cycle[11];
        wait_until(k + RESULT_CYCLE - 1);
        if (ctl.result_held || ctl.done_pulse) fail("result before its cycle");
        wait_until(k + RESULT_CYCLE);
        if (!ctl.result_held || !ctl.done_pulse || ctl.result_first != 10)
          fail("window 10 not taken in its cycle");
        wait (fs_cycle.exists(12));
        k = fs_cycle[12];
        wait_until(k + RESULT_CYCLE - 1);
        if (!ctl.result_held || ctl.result_first != 10)
          fail("result 10 gone before the closing cycle");
        wait_until(k + RESULT_CYCLE);
        if (!ctl.result_held || ctl.result_first != 11 || !ctl.done_pulse || ctl.overrun_pulse) begin
          fail("release in the closing cycle did not free 10 for 11");
        end
        wait (fs_cycle.exists(13));
        k = fs_cycle[13];
        wait_until(k + RESULT_CYCLE);
        if (!ctl.result_held || ctl.result_first != 11 || !ctl.overrun_pulse || ctl.done_pulse) begin
          fail("late release did not lose window 12");
        end
        wait_until(k + RESULT_CYCLE + 1);
        if (ctl.result_held) fail("late release did not free result 11");
      end
    join
    drain();
    if (got.size() != 4 || overruns_seen != 3 || ctl.overrun != 3) begin
      fail($sformatf("%0d results and %0d overruns, expected 4 and 3", got.size(), overruns_seen));
    end
    foreach (got[n]) begin
      longint unsigned want_first = n < 2 ? 10 + n : 11 + n;
      if (got[n].first != want_first) fail($sformatf("result %0d is frame %0d", n, got[n].first));
    end
    for (int n = 0; n < 4 && n < got.size(); n++) begin
      if (got[n].frames != expected[n<2?n : n+1].frames) fail("result frames");
      for (int c = 0; c < DECOY_COUNTERS; c++) begin
        if (got[n].counts[c] != expected[n<2?n : n+1].counts[c])
          fail($sformatf("result %0d count %0d", n, c));
      end
    end
  endtask

  task automatic test_reset_mid();
    logic [31:0] rdata;
    logic [31:0] word5;
    fill_table(256);
    word5 = {
      table_model[95],
      table_model[94],
      table_model[93],
      table_model[92],
      table_model[91],
      table_model[90],
      table_model[89],
      table_model[88],
      table_model[87],
      table_model[86],
      table_model[85],
      table_model[84],
      table_model[83],
      table_model[82],
      table_model[81],
      table_model[80]
    };
    runs.push_back(make_run(50, 30, make_cfg(1, 0, 40)));
    model_runs();
    build_segments();
    fork
      drive_runs();
      begin
        repeat ($urandom_range(100, 200)) @(negedge clk);
      end
    join_any
    disable fork;
    do_reset($urandom_range(1, 4));
    // An access in the first cycle after reset
    ctl.table_addr = DECOY_WORD_ADDR_W'(5);
    ctl.table_write = 1'b0;
    ctl.table_request = 1'b1;
    @(negedge clk);
    ctl.table_request = 1'b0;
    if (!ctl.table_ack) fail("access in the first cycle after reset not answered");
    if (ctl.table_rdata != word5) fail("table lost its contents in reset");
    if (ctl.result_held || ctl.window_open || ctl.overrun != 0 || ctl.result_frames != 0
        || ctl.result_first != 0) begin
      fail("result state survived reset");
    end
    for (int n = 0; n < DECOY_COUNTERS; n++)
      if (ctl.result_counts[n] != 0) fail("count survived reset");
    runs.delete();
    held_cfg = DECOY_CFG_RESET;
    runs.push_back(make_run(90, 9, make_cfg(1, 0, 3)));
    play();
  endtask

  task automatic test_limits();
    run_c run;
    fill_table(256);
    run = make_run(10, 30, make_cfg(1, 0, 30));
    foreach (run.frames[n]) begin
      run.frames[n].recs.delete();
      run.frames[n].groups.delete();
      for (int k = 0; k < FRAME_LIMIT - 1; k++) begin
        rec_s r = random_rec();
        r.slot = 0;
        run.frames[n].recs.push_back(r);
      end
    end
    // One frame with its detections at the limit, one with its events
    run.frames[20].recs.push_back(run.frames[20].recs[0]);
    for (int k = 0; k < FRAME_LIMIT; k++) begin
      run.frames[24].groups.push_back('{class_id: 1, basis: 0, kind: KIND_DROPPED});
    end
    runs.push_back(run);
    idle_percent = 0;
    play();
  endtask

  task automatic test_random();
    longint unsigned number = $urandom_range(0, 1000);
    int unsigned count = $urandom_range(3, 6);
    fill_table(256);
    uncovered_percent = $urandom_range(0, 2);
    idle_percent = $urandom_range(0, 60);
    for (int r = 0; r < count; r++) begin
      decoy_cfg_t cfg = make_cfg(
          $urandom_range(0, 9) != 0, $urandom_range(0, 1), $urandom_range(0, 6)
      );
      run_c run = make_run(number, $urandom_range(0, 40), cfg);
      foreach (run.frames[n]) begin
        if ($urandom_range(0, 29) == 0) run.frames[n].realign = 1;
        if ($urandom_range(0, 49) == 0) run.frames[n].restart = 1;
        if ($urandom_range(0, 49) == 0) run.frames[n].unlocked = 1;
        if ($urandom_range(0, 19) == 0) begin
          cfg = make_cfg($urandom_range(0, 9) != 0, $urandom_range(0, 1), $urandom_range(0, 6));
          run.frames[n].reconfig = 1;
        end
        if ($urandom_range(0, 29) == 0) run.frames[n].reconfig = 1;
        run.frames[n].cfg = cfg;
      end
      if (run.frames.size() != 0) begin
        longint unsigned start = number + $urandom_range(0, 2);
        int unsigned size = $urandom_range(1, 5);
        while (start + size <= number + run.frames.size()) begin
          verdicts.push_back('{first: start, next: start + size, good: $urandom_range(0, 5) != 0
                             });
          start += size + ($urandom_range(0, 7) == 0 ? 1 : 0);
        end
      end
      runs.push_back(run);
      number += run.frames.size() + $urandom_range(1, 4);
    end
    release_mode = $urandom_range(0, 5) == 0;
    play();
  endtask

  // ---------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    ctl.table_request = 1'b0;
    ctl.table_write = 1'b0;
    ctl.table_addr = '0;
    ctl.table_wdata = '0;
    ctl.release_result = 1'b0;
    tap.valid = '0;
    tap.frame_start = 1'b0;
    tap.run_end = 1'b0;
    judged.valid = 1'b0;
    in_rec.run = 1'b0;
    in_rec.sift_cfg = SIFT_CFG_RESET;
    in_rec.decoy_cfg = DECOY_CFG_RESET;
    in_rec.slot_class = '0;
    idle_input();
    clear_schedules();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    reset_end = cycle + 1;
    case (test_name)
      "passthrough": test_passthrough();
      "table": test_table();
      "frames": test_frames();
      "discards": test_discards();
      "qualify": test_qualify();
      "run_pulse": test_run_pulse();
      "slip_example": test_slip_example();
      "overrun": test_overrun();
      "release_timing": test_release_timing();
      "reset_mid": test_reset_mid();
      "limits": test_limits();
      default: test_random();
    endcase
    if (test_name != "passthrough" && test_name != "release_timing" && expected.size() == 0) begin
      fail("the test expected no result");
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
