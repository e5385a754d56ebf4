// Unit testbench of the register file
//
// The bench drives APB transfers and the unit side of every control
// interface. Expected values come from its own copy of the register table:
// reset values, writable bits and access types, a mirror of every RW
// register, and images of the status the bench drives. It answers the table
// window itself, with random delays and the refusal rules of the table, and
// the residual window of the stats unit from its own bin contents. For the
// decoy commit sweep it stands in for the slot map's commit of ENABLE.
// +test=NAME runs one group (all by default), and +transfers=N sizes the
// random mix.
module tb_abq_csr;
  import abq_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned TABLE_DELAY_MAX = 12;
  localparam int unsigned RESID_DELAY_MAX = 40;
  localparam int unsigned RESID_BINS = 256;
  localparam logic [31:0] PRESET_OVERFLOW = 32'hFFFF_FFFD;
  localparam logic [31:0] PRESET_DEAD_TIME = 32'hFFFF_FFFE;
  localparam logic [31:0] PRESET_FS_DROP = 32'hFFFF_FFFC;
  localparam logic [31:0] CAUSE_ALL = 32'hF_FFFF;

  typedef enum int {
    KIND_RW,
    KIND_RO,
    KIND_WO,
    KIND_W1C,
    KIND_GUARDED,
    KIND_SKEW,
    KIND_DELAY,
    KIND_ARM,
    KIND_DMA_ERR,
    KIND_TABLE,
    KIND_RESID,
    KIND_DECOY_TABLE,
    KIND_PILOT_STAT
  } reg_kind_e;

  typedef struct {
    string name;
    logic [APB_ADDR_W-1:0] addr;
    reg_kind_e kind;
    logic [31:0] reset;
    logic [31:0] mask;
  } reg_desc_t;

  // Command outputs watched for pulses
  typedef enum int {
    PULSE_LOAD,
    PULSE_CAL_START,
    PULSE_CAL_SWAP,
    PULSE_TABLE,
    PULSE_ACQ_START,
    PULSE_ACQ_ABORT,
    PULSE_RESTART,
    PULSE_OFFSET_ARM,
    PULSE_ERROR_CLEAR,
    PULSE_SNAPSHOT,
    PULSE_RESID,
    PULSE_CONFIG_WRITE,
    PULSE_SWITCH,
    PULSE_COUNT
  } pulse_e;

  tb_abq_csr_if bench ();
  abq_apb_if apb ();
  abq_tdc_ctl_if tdc ();
  abq_merge_ctl_if merge ();
  abq_servo_ctl_if servo ();
  abq_slot_ctl_if slot ();
  abq_dma_ctl_if dma ();
  abq_fsync_ctl_if fsync ();
  abq_stats_ctl_if stats ();
  abq_gate_ctl_if gate ();
  abq_sift_ctl_if sift ();
  abq_decoy_ctl_if decoy ();

  abq_csr dut (
      .clk  (bench.clk),
      .rst_n(bench.rst_n),
      .apb  (apb),
      .tdc  (tdc),
      .merge(merge),
      .servo(servo),
      .slot (slot),
      .dma  (dma),
      .fsync(fsync),
      .stats(stats),
      .gate (gate),
      .sift (sift),
      .decoy(decoy),
      .irq  (bench.irq)
  );

  // Clock and watchdog
  initial begin
    bench.clk = 1'b0;
    forever #1 bench.clk = ~bench.clk;
  end

  // Cycle count, read at falling edges to name the cycle in progress
  initial bench.cycle = 0;

  always @(posedge bench.clk) begin
    bench.cycle <= bench.cycle + 1;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge bench.clk);
    $fatal(1, "watchdog: test ran past %0d cycles", WATCHDOG_CYCLES);
  end

  // Drop counters preset near the top, for the saturation test
  always @(posedge bench.preset) begin
    force dut.u_tdc.overflow_count = {NUM_INPUTS{PRESET_OVERFLOW}};
    force dut.u_tdc.dead_time_count = {NUM_INPUTS{PRESET_DEAD_TIME}};
    @(negedge bench.clk);
    release dut.u_tdc.overflow_count;
    release dut.u_tdc.dead_time_count;
  end

  always @(posedge bench.preset) begin
    force dut.u_slot.fs_hist_drops = PRESET_FS_DROP;
    @(negedge bench.clk);
    release dut.u_slot.fs_hist_drops;
  end

  class csr_bench;
    virtual tb_abq_csr_if bench;
    virtual abq_apb_if apb;
    virtual abq_tdc_ctl_if tdc;
    virtual abq_merge_ctl_if merge;
    virtual abq_servo_ctl_if servo;
    virtual abq_slot_ctl_if slot;
    virtual abq_dma_ctl_if dma;
    virtual abq_fsync_ctl_if fsync;
    virtual abq_stats_ctl_if stats;
    virtual abq_gate_ctl_if gate;
    virtual abq_sift_ctl_if sift;
    virtual abq_decoy_ctl_if decoy;

    // Bench state
    reg_desc_t regs[$];
    logic [31:0] mirror[logic [APB_ADDR_W-1:0]];
    logic [31:0] decoy_table_model[int unsigned];
    int errors;
    int checks;
    string test_name;
    int transfers;
    logic count_running;

    // Pulse sources on the unit side, by cause bit
    logic [IRQ_W-1:0] cause_source;
    logic [NUM_INPUTS-1:0] overflow_source;
    logic [NUM_INPUTS-1:0] dead_time_source;
    logic [IRQ_W-1:0] commit_cause;
    logic [NUM_INPUTS-1:0] commit_overflow;
    logic [NUM_INPUTS-1:0] commit_dead_time;
    logic [NUM_INPUTS-1:0][31:0] overflow_model;
    logic [NUM_INPUTS-1:0][31:0] dead_time_model;
    logic fs_drop_source;
    logic commit_fs_drop;

    // The servo's load of SELECT and its refusals
    logic load_source;
    logic commit_load;
    logic refused_source;
    logic commit_refused;
    logic switch_refused_model;
    logic [31:0] fs_drop_model;

    // Pulse monitors
    int pulse_count[PULSE_COUNT];
    logic [NUM_INPUTS-1:0] start_mask_seen;
    logic [4:0] start_hits_seen;
    logic [SLOT_W-1:0] arm_offset_seen;

    // Table behind the window
    logic [TABLE_W-1:0] table_model[NUM_INPUTS][2][TABLE_DEPTH];
    logic table_busy;
    logic table_acked;
    int table_requests;
    int table_min_delay;
    int table_max_delay;

    // Residual histogram behind its window
    logic [31:0] resid_model[NUM_DATA_INPUTS][RESID_BINS];
    logic resid_busy;
    logic resid_acked;
    int resid_requests;
    int resid_max_delay;

    // Models of the latched high halves and of accepted offset arms
    logic [31:0] count_high_model;
    logic [31:0] frame_high_model;
    int arms_expected;
    int config_writes_expected;

    // ENABLE as written, in the cycle in progress and the one before
    logic decoy_enable_written;
    logic decoy_enable_last;

    // Stand-in for the slot map's commit of ENABLE
    logic decoy_commit_model;
    logic decoy_commit_every;
    int decoy_commit_at;
    logic decoy_committed;
    logic decoy_counting_next;

    // Model of the seed mark
    logic seed_mark_model;
    logic [7:0] len_m1_values[5] = '{8'h00, 8'h01, 8'h7F, 8'hFE, 8'hFF};

    // Pulse sources onto the unit side, by cause bit
    function void drive_sources();
      dma.ring_pulse = cause_source[0];
      dma.error_pulse = cause_source[1];
      dma.ring_drop_pulse = cause_source[2];
      dma.buffer_drop_pulse = cause_source[3];
      merge.overflow = overflow_source | NUM_INPUTS'(cause_source[4]);
      tdc.preload_refused = cause_source[5];
      tdc.cal_done_pulse = cause_source[6];
      servo.acq_done_pulse = cause_source[7];
      servo.acq_fail_pulse = cause_source[8];
      servo.lock_gained_pulse = cause_source[9];
      servo.lock_lost_pulse = cause_source[10];
      fsync.fs_lock_pulse = cause_source[11];
      fsync.fs_miss_pulse = cause_source[12];
      fsync.fs_slip_pulse = cause_source[13];
      stats.snapshot_pulse = cause_source[14];
      stats.hist_drop_pulse = cause_source[15];
      gate.late_pulse = cause_source[16];
      decoy.done_pulse = cause_source[17];
      decoy.overrun_pulse = cause_source[18];
      servo.switch_pulse = cause_source[19];
      servo.pilot_active_load = load_source;
      servo.switch_refused_pulse = refused_source;
      fsync.fs_hist_drop_pulse = fs_drop_source;
      tdc.dead_time_drop = dead_time_source;
    endfunction

    // Time base stand-in
    task run_time_base();
      forever begin
        @(negedge bench.clk);
        if (count_running) tdc.count = tdc.count + 1'b1;
      end
    endtask

    // Drop counter model, from the pulses the bench sends
    task run_counter_model();
      forever begin
        @(posedge bench.clk);
        if (!bench.rst_n) begin
          overflow_model  = '0;
          dead_time_model = '0;
          fs_drop_model   = '0;
        end else begin
          for (int i = 0; i < NUM_INPUTS; i++) begin
            if (merge.overflow[i] && overflow_model[i] != '1) overflow_model[i]++;
            if (tdc.dead_time_drop[i] && dead_time_model[i] != '1) dead_time_model[i]++;
          end

          // FS_HIST_DROP restarts when a write sets ENABLE from 0
          if (apb.psel && apb.penable && apb.pready && apb.pwrite && apb.paddr == 16'h500
              && apb.pstrb[0] && apb.pwdata[0] && !fsync.fs_enable) begin
            fs_drop_model = '0;
          end else if (fsync.fs_hist_drop_pulse && fs_drop_model != '1) begin
            fs_drop_model++;
          end
        end
      end
    endtask

    // Command pulses, and no transfer completing in reset
    task run_monitors();
      forever begin
        @(posedge bench.clk);
        if (!bench.rst_n && apb.pready) fail("PREADY high while rst_n is low");
        if (bench.rst_n) begin
          if (servo.switch_request) pulse_count[PULSE_SWITCH]++;
          if (tdc.preload_load) pulse_count[PULSE_LOAD]++;
          if (tdc.cal_start) begin
            pulse_count[PULSE_CAL_START]++;
            start_mask_seen = tdc.cal_mask;
            start_hits_seen = tdc.cal_hits_log2;
          end
          if (tdc.cal_swap) pulse_count[PULSE_CAL_SWAP]++;
          if (tdc.table_request) pulse_count[PULSE_TABLE]++;
          if (servo.acq_start) pulse_count[PULSE_ACQ_START]++;
          if (servo.acq_abort) pulse_count[PULSE_ACQ_ABORT]++;
          if (servo.restart) pulse_count[PULSE_RESTART]++;
          if (slot.offset_arm) begin
            pulse_count[PULSE_OFFSET_ARM]++;
            arm_offset_seen = slot.offset;
          end
          if (dma.error_clear) pulse_count[PULSE_ERROR_CLEAR]++;
          if (apb.psel && apb.penable && apb.pready && apb.pwrite && apb.paddr == 16'h33C
              && apb.pstrb[0] && apb.pwdata[4]) begin
            switch_refused_model = 1'b0;
          end
          if (servo.switch_refused_pulse) switch_refused_model = 1'b1;
          if (stats.snapshot) pulse_count[PULSE_SNAPSHOT]++;
          if (stats.resid_request) pulse_count[PULSE_RESID]++;
          if (slot.config_write) pulse_count[PULSE_CONFIG_WRITE]++;
        end
      end
    endtask

    // Table responder: answers each request after a random delay, refusing
    // what the table refuses (input above 8, address above 191, a write to the
    // active bank, judged when it answers).
    task run_table_responder();
      forever begin
        @(negedge bench.clk);
        tdc.table_ack   = 1'b0;
        tdc.table_error = 1'b0;
        if (bench.rst_n && tdc.table_request) table_respond();
      end
    endtask

    task table_respond();
      logic write;
      logic [INPUT_W-1:0] input_id;
      logic bank;
      logic [TABLE_ADDR_W-1:0] addr;
      logic [TABLE_W-1:0] wdata;
      logic refuse;
      int delay;

      if (table_busy) begin
        fail("table request while one is outstanding");
      end
      table_busy  = 1'b1;
      table_acked = 1'b0;
      table_requests++;
      write = tdc.table_write;
      input_id = tdc.table_input;
      bank = tdc.table_bank;
      addr = tdc.table_addr;
      wdata = tdc.table_wdata;
      delay = $urandom_range(table_min_delay, table_max_delay);
      repeat (delay) begin
        @(negedge bench.clk);
        if (!bench.rst_n) begin
          table_busy = 1'b0;
          return;
        end
      end

      refuse = input_id >= INPUT_W'(NUM_INPUTS) || addr >= TABLE_ADDR_W'(TABLE_DEPTH);
      if (!refuse && write && tdc.active_bank[input_id] == bank) begin
        refuse = 1'b1;
      end
      tdc.table_ack   = 1'b1;
      tdc.table_error = refuse;
      tdc.table_rdata = TABLE_W'($urandom);
      if (!refuse) begin
        if (write) begin
          table_model[input_id][bank][addr] = wdata;
        end else begin
          tdc.table_rdata = table_model[input_id][bank][addr];
        end
      end
      table_busy  = 1'b0;
      table_acked = 1'b1;
    endtask

    // DECOY_CTRL.ENABLE as written, from the writes the bus completes
    task run_decoy_enable_model();
      forever begin
        @(posedge bench.clk);
        if (!bench.rst_n) begin
          decoy_enable_written = 1'b0;
          decoy_enable_last = 1'b0;
        end else begin
          decoy_enable_last = decoy_enable_written;
          if (apb.psel && apb.penable && apb.pready && apb.pwrite && apb.paddr == 16'hA00
              && apb.pstrb[0] && !apb.pslverr) begin
            decoy_enable_written = apb.pwdata[0];
          end
        end
      end
    endtask

    // The slot map's commit as the decoy commit sweep drives COUNTING: a
    // commit in cycle c takes ENABLE as written in cycle c, and COUNTING
    // shows it from cycle c + 2. It commits in cycle decoy_commit_at, or in
    // every cycle as while RUN = 0.
    task run_decoy_commit_model();
      forever begin
        @(negedge bench.clk);
        if (decoy_commit_model) begin
          slot.decoy_enable   = decoy_counting_next;
          decoy_counting_next = decoy_committed;
          if (decoy_commit_every || bench.cycle == decoy_commit_at) begin
            decoy_committed = slot.decoy.enable;
          end
        end
      end
    endtask

    // Residual window responder: answers each request after a random delay
    task run_resid_responder();
      forever begin
        @(negedge bench.clk);
        stats.resid_ack = 1'b0;
        if (bench.rst_n && stats.resid_request) resid_respond();
      end
    endtask

    task resid_respond();
      logic [INPUT_W-1:0] input_id;
      logic [7:0] bin;
      int delay;
      if (resid_busy) fail("residual request while one is outstanding");
      resid_busy  = 1'b1;
      resid_acked = 1'b0;
      resid_requests++;
      input_id = stats.resid_input;
      bin = stats.resid_bin;
      delay = $urandom_range(0, resid_max_delay);
      repeat (delay) begin
        @(negedge bench.clk);
        if (!bench.rst_n) begin
          resid_busy = 1'b0;
          return;
        end
      end
      checks++;
      if (input_id >= INPUT_W'(NUM_DATA_INPUTS)) begin
        fail($sformatf("residual request for input %0d", input_id));
        input_id = '0;
      end
      stats.resid_ack = 1'b1;
      stats.resid_rdata = resid_model[input_id[2:0]][bin];
      resid_busy = 1'b0;
      resid_acked = 1'b1;
    endtask

    // Checks
    function void fail(string message);
      errors++;
      $error("%s", message);
    endfunction

    function void expect_equal(string what, logic [31:0] got, logic [31:0] want);
      checks++;
      if (got !== want) begin
        fail($sformatf("%s: got 0x%08h, expected 0x%08h", what, got, want));
      end
    endfunction

    // Register table
    function void add_reg(string name, logic [APB_ADDR_W-1:0] addr, reg_kind_e kind,
                          logic [31:0] reset, logic [31:0] mask);
      reg_desc_t entry;
      entry.name  = name;
      entry.addr  = addr;
      entry.kind  = kind;
      entry.reset = reset;
      entry.mask  = mask;
      regs.push_back(entry);
    endfunction

    function void build_register_table();
      add_reg("ID", 16'h000, KIND_RO, 32'h4142_514B, '0);
      add_reg("VERSION", 16'h004, KIND_RO, 32'h0001_0000, '0);
      add_reg("RUN", 16'h008, KIND_RW, 32'h0, 32'h1);
      add_reg("STATUS", 16'h00C, KIND_RO, '0, '0);
      add_reg("IRQ_CAUSE", 16'h010, KIND_W1C, 32'h0, CAUSE_ALL);
      add_reg("IRQ_MASK", 16'h014, KIND_RW, 32'h0, CAUSE_ALL);
      add_reg("CH_EN", 16'h018, KIND_RW, 32'h1FF, 32'h3FF);
      add_reg("DEAD_TIME", 16'h01C, KIND_RW, 32'd8, 32'hFF);
      add_reg("PRELOAD_LO", 16'h020, KIND_RW, 32'h0, 32'hFFFF_FFFF);
      add_reg("PRELOAD_HI", 16'h024, KIND_RW, 32'h0, 32'hFFFF);
      add_reg("TB_CTRL", 16'h028, KIND_WO, 32'h0, 32'h0);
      add_reg("COUNT_LO", 16'h02C, KIND_RO, '0, '0);
      add_reg("COUNT_HI", 16'h030, KIND_RO, '0, '0);
      add_reg("CNT_CTRL", 16'h034, KIND_WO, 32'h0, 32'h0);
      add_reg("CH_STAT", 16'h038, KIND_RO, 32'h3FF, '0);
      for (int i = 0; i < NUM_INPUTS; i++) begin
        add_reg($sformatf("SKEW%0d", i), 16'h040 + 16'(4 * i), KIND_SKEW, 32'h0, 32'h3FFF);
        add_reg($sformatf("OVF_COUNT%0d", i), 16'h080 + 16'(4 * i), KIND_RO, '0, '0);
        add_reg($sformatf("DT_DROP%0d", i), 16'h0C0 + 16'(4 * i), KIND_RO, '0, '0);
        add_reg($sformatf("SPAN_TAPS%0d", i), 16'h108 + 16'(4 * i), KIND_RO, '0, '0);
      end
      add_reg("CAL_CTRL", 16'h100, KIND_RW, 32'h0014_1FF0, 32'h001F_1FFC);
      add_reg("CAL_STAT", 16'h104, KIND_RO, '0, '0);
      add_reg("TBL_ADDR", 16'h130, KIND_RW, 32'h0, 32'hF1FF);
      add_reg("TBL_DATA", 16'h134, KIND_TABLE, 32'h0, 32'h1FFF);
      add_reg("PILOT_CFG", 16'h200, KIND_RW, 32'h6419_0100, 32'hFFFF_03FF);
      add_reg("ACQ_CTRL", 16'h204, KIND_WO, 32'h0, 32'h0);
      add_reg("ACQ_STAT", 16'h208, KIND_RO, '0, '0);
      add_reg("ACQ_TEST", 16'h20C, KIND_RW, 32'h0010_0030, 32'hFFFF_00FF);
      add_reg("TEMPLATE0", 16'h210, KIND_RW, 32'hF4F4_F4F4, 32'hFFFF_FFFF);
      add_reg("TEMPLATE1", 16'h214, KIND_RW, 32'h2004_F4F4, 32'hFFFF_FFFF);
      add_reg("TEMPLATE2", 16'h218, KIND_RW, 32'hF404_2040, 32'hFFFF_FFFF);
      add_reg("TEMPLATE3", 16'h21C, KIND_RW, 32'hF4F4_F4F4, 32'hFFFF_FFFF);
      add_reg("ACQ_FREQ", 16'h220, KIND_RO, '0, '0);
      add_reg("ACQ_PHASE", 16'h224, KIND_RO, '0, '0);
      add_reg("SERVO_CFG", 16'h300, KIND_RW, 32'h1000_03E8, 32'hFFFF_FFFF);
      add_reg("SERVO_CTRL", 16'h304, KIND_RW, 32'h0000_0800, 32'h0000_1F01);
      add_reg("SLOT_PERIOD", 16'h308, KIND_RW, 32'h9D49_5183, 32'hFFFF_FFFF);
      add_reg("LOCK_CFG", 16'h30C, KIND_RW, 32'h00EC_0C40, 32'hFFFF_FFFF);
      add_reg("LOCK_STAT", 16'h310, KIND_RO, '0, '0);
      add_reg("LOCK_FREQ", 16'h314, KIND_RO, '0, '0);
      add_reg("LOCK_PHASE", 16'h318, KIND_RO, '0, '0);
      add_reg("DCO_WORD", 16'h31C, KIND_RO, '0, '0);
      add_reg("PILOT_MISS", 16'h320, KIND_RO, '0, '0);
      add_reg("PILOT_OUTLIER", 16'h324, KIND_RO, '0, '0);
      add_reg("LOCK_LOSS", 16'h328, KIND_RO, '0, '0);
      add_reg("PHOTON_CFG", 16'h32C, KIND_RW, 32'h000A_0400, 32'h00FF_FFFF);
      add_reg("EPOCH_COUNT", 16'h330, KIND_RO, '0, '0);
      add_reg("PILOT_SEL", 16'h334, KIND_RW, 32'h4, 32'h7);
      add_reg("PILOT_SWITCH_CFG", 16'h338, KIND_RW, 32'h0801_0004, 32'h0FFF_FFFF);
      add_reg("PILOT_STAT", 16'h33C, KIND_PILOT_STAT, '0, '0);
      add_reg("SWITCH_COUNT", 16'h340, KIND_RO, '0, '0);
      add_reg("STANDBY_MISS", 16'h344, KIND_RO, '0, '0);
      add_reg("PILOT_OFFSET_A", 16'h348, KIND_RO, '0, '0);
      add_reg("PILOT_OFFSET_B", 16'h34C, KIND_RO, '0, '0);
      add_reg("FRAME_CFG", 16'h400, KIND_RW, 32'h4004_00FF, 32'hFF07_FFFF);
      add_reg("GATE_CFG", 16'h404, KIND_RW, 32'h0, 32'h0FFF_0FFF);
      add_reg("AP_WINDOW", 16'h408, KIND_RW, 32'h0, 32'hFFFF);
      add_reg("FRAME_OFFSET", 16'h40C, KIND_RO, '0, '0);
      add_reg("FRAME_NUM_LO", 16'h410, KIND_RO, '0, '0);
      add_reg("FRAME_NUM_HI", 16'h414, KIND_RO, '0, '0);
      add_reg("OFFSET_ARM", 16'h418, KIND_ARM, 32'h0, 32'hFFFF);
      add_reg("SLOT_STAT", 16'h41C, KIND_RO, '0, '0);
      add_reg("FS_CTRL", 16'h500, KIND_RW, 32'h0000_0800, 32'h0000_FF03);
      add_reg("FS_STAT", 16'h504, KIND_RO, '0, '0);
      add_reg("FS_TEST", 16'h508, KIND_RW, 32'h0020_0008, 32'h00FF_FFFF);
      add_reg("FS_TRACK", 16'h50C, KIND_RW, 32'h0000_0920, 32'h0000_FFFF);
      add_reg("FS_PEAK", 16'h510, KIND_RO, '0, '0);
      add_reg("FS_HIST_DROP", 16'h514, KIND_RO, '0, '0);
      for (int i = 0; i < 32; i++) begin
        add_reg($sformatf("MARKER%0d", i), 16'h580 + 16'(4 * i), KIND_RW, 32'h0, 32'hFFFF_FFFF);
      end
      add_reg("RING_BASE_LO", 16'h700, KIND_GUARDED, 32'h0, 32'hFFFF_FF00);
      add_reg("RING_BASE_HI", 16'h704, KIND_GUARDED, 32'h0, 32'hFF);
      add_reg("RING_SIZE", 16'h708, KIND_GUARDED, 32'h0, 32'hFFFF_FF00);
      add_reg("RING_RD", 16'h70C, KIND_RW, 32'h0, 32'hFFFF_FFF8);
      add_reg("RING_WR", 16'h710, KIND_RO, '0, '0);
      add_reg("WB_ADDR_LO", 16'h714, KIND_GUARDED, 32'h0, 32'hFFFF_FFF8);
      add_reg("WB_ADDR_HI", 16'h718, KIND_GUARDED, 32'h0, 32'hFF);
      add_reg("DMA_CTRL", 16'h71C, KIND_GUARDED, 32'h0, 32'h1);
      add_reg("IRQ_COUNT", 16'h720, KIND_RW, 32'd64, 32'hFFFF);
      add_reg("IRQ_TIMEOUT", 16'h724, KIND_RW, 32'd3840, 32'hFF_FFFF);
      add_reg("DMA_ERR", 16'h728, KIND_DMA_ERR, '0, '0);
      add_reg("ERR_ADDR_LO", 16'h72C, KIND_RO, '0, '0);
      add_reg("ERR_ADDR_HI", 16'h730, KIND_RO, '0, '0);
      add_reg("DROP_RING", 16'h734, KIND_RO, '0, '0);
      add_reg("DROP_BUFFER", 16'h738, KIND_RO, '0, '0);
      add_reg("DROP_BUS", 16'h73C, KIND_RO, '0, '0);
      add_reg("DMA_STAT", 16'h740, KIND_RO, '0, '0);
      add_reg("STATS_CTRL", 16'h600, KIND_WO, 32'h0, 32'h0);
      for (int i = 0; i < NUM_DATA_INPUTS; i++) begin
        add_reg($sformatf("STATS_COUNT%0d", i), 16'h640 + 16'(4 * i), KIND_RO, '0, '0);
        add_reg($sformatf("STATS_GATED%0d", i), 16'h680 + 16'(4 * i), KIND_RO, '0, '0);
      end
      add_reg("STATS_SLIPS", 16'h6C0, KIND_RO, '0, '0);
      add_reg("STATS_LOCK_LOSS", 16'h6C4, KIND_RO, '0, '0);
      add_reg("RESID_ADDR", 16'h6C8, KIND_RW, 32'h0, 32'h7FF);
      add_reg("RESID_DATA", 16'h6CC, KIND_RESID, 32'h0, 32'h0);
      add_reg("STATS_HIST_DROP", 16'h6D0, KIND_RO, '0, '0);
      for (int p = 0; p < NUM_PILOTS; p++) begin
        add_reg($sformatf("STATS_PILOT%0d", p), 16'h6D4 + 16'(4 * p), KIND_RO, '0, '0);
      end
      add_reg("GATE_CTRL", 16'h800, KIND_RW, 32'h00FF_0040, 32'h00FF_FFF1);
      add_reg("GATE_STAT", 16'h804, KIND_RO, '0, '0);
      add_reg("GATE_HOLDOFF", 16'h808, KIND_RW, 32'h0, 32'hFFFF);
      add_reg("GATE_MIN_GAP", 16'h80C, KIND_RW, 32'h0, 32'hFFFF);
      for (int i = 0; i < NUM_DATA_INPUTS; i++) begin
        add_reg($sformatf("GATE_DELAY%0d", i), 16'h820 + 16'(4 * i), KIND_DELAY, 32'h0, 32'h3_FFFF);
        add_reg($sformatf("GATE_WIDTH%0d", i), 16'h840 + 16'(4 * i), KIND_RW, 32'h0, 32'hFFFF);
        add_reg($sformatf("GATE_GATES%0d", i), 16'h860 + 16'(4 * i), KIND_RO, '0, '0);
        add_reg($sformatf("GATE_HELD%0d", i), 16'h880 + 16'(4 * i), KIND_RO, '0, '0);
        add_reg($sformatf("GATE_LATE%0d", i), 16'h8A0 + 16'(4 * i), KIND_RO, '0, '0);
        add_reg($sformatf("GATE_SKIPPED%0d", i), 16'h8C0 + 16'(4 * i), KIND_RO, '0, '0);
      end
      add_reg("SIFT_CTRL", 16'h900, KIND_RW, 32'h0000_0700, 32'h0000_0F03);
      add_reg("SIFT_MAP", 16'h904, KIND_RW, 32'h0, 32'hFFFF_FFFF);
      add_reg("SIFT_EARLY", 16'h908, KIND_RW, 32'h0800_0000, 32'h1FFF_0FFF);
      add_reg("SIFT_LATE", 16'h90C, KIND_RW, 32'h1000_0800, 32'h1FFF_0FFF);
      add_reg("SIFT_ACCEPT", 16'h910, KIND_RW, 32'h1000_0000, 32'h1FFF_0FFF);
      add_reg("SIFT_SEED", 16'h914, KIND_RW, 32'h1, 32'hFFFF_FFFF);
      add_reg("SIFT_STAT", 16'h918, KIND_RO, '0, '0);
      for (int n = 0; n < SIFT_COUNTERS; n++) begin
        add_reg($sformatf("SIFT_COUNT%0d", n), 16'h940 + 16'(4 * n), KIND_RO, '0, '0);
      end
      add_reg("DECOY_CTRL", 16'hA00, KIND_RW, 32'h2, 32'h3);
      add_reg("DECOY_CFG", 16'hA04, KIND_RW, 32'h1, 32'hFFFF);
      add_reg("DECOY_STAT", 16'hA08, KIND_RO, '0, '0);
      add_reg("DECOY_RELEASE", 16'hA0C, KIND_WO, 32'h0, 32'h0);
      add_reg("DECOY_TBL_ADDR", 16'hA10, KIND_RW, 32'h0, 32'hFFF);
      add_reg("DECOY_TBL_DATA", 16'hA14, KIND_DECOY_TABLE, 32'h0, 32'hFFFF_FFFF);
      add_reg("DECOY_FRAMES", 16'hA18, KIND_RO, '0, '0);
      add_reg("DECOY_FIRST_LO", 16'hA1C, KIND_RO, '0, '0);
      add_reg("DECOY_FIRST_HI", 16'hA20, KIND_RO, '0, '0);
      add_reg("DECOY_OVERRUN", 16'hA24, KIND_RO, '0, '0);
      for (int n = 0; n < DECOY_COUNTERS; n++) begin
        add_reg($sformatf("DECOY_COUNT%0d", n), 16'hA40 + 16'(4 * n), KIND_RO, '0, '0);
      end
    endfunction

    function int find_reg(logic [APB_ADDR_W-1:0] addr);
      foreach (regs[i]) begin
        if (regs[i].addr == addr) return i;
      end
      return -1;
    endfunction

    function logic is_stored(reg_kind_e kind);
      return kind inside {KIND_RW, KIND_GUARDED, KIND_SKEW, KIND_DELAY, KIND_ARM};
    endfunction

    function void reset_mirror();
      mirror.delete();
      foreach (regs[i]) begin
        if (is_stored(regs[i].kind)) mirror[regs[i].addr] = regs[i].reset;
      end
      seed_mark_model = 1'b0;
    endfunction

    function logic [31:0] sign_extend14(logic [31:0] value);
      return {{18{value[13]}}, value[13:0]};
    endfunction

    function logic [31:0] sign_extend18(logic [31:0] value);
      return {{14{value[17]}}, value[17:0]};
    endfunction

    // What a read of a stored register returns
    function logic [31:0] stored_image(int index);
      logic [31:0] value;
      value = mirror[regs[index].addr];
      case (regs[index].kind)
        KIND_SKEW: return sign_extend14(value);
        KIND_DELAY: return sign_extend18(value);
        default: return value;
      endcase
    endfunction

    // What a read of a status register returns, from the values the bench drives

    function logic [31:0] status_image(logic [APB_ADDR_W-1:0] addr);
      logic [31:0] image;
      image = '0;
      case (addr)
        16'h000: image = 32'h4142_514B;
        16'h004: image = 32'h0001_0000;
        16'h00C: begin
          image[0] = tdc.tables_ready;
          image[1] = idle_model();
          image[2] = dma.error;
          image[3] = servo.locked;
          image[4] = fsync.fs_locked;
          image[5] = tdc.cal_busy;
          image[6] = servo.acq_busy;
          image[7] = slot.offset_pending;
          image[12:8] = dma.bursts_outstanding;
        end
        16'h02C: image = tdc.count[31:0];
        16'h038: image = {22'd0, ~(tdc.input_busy | merge.pending)};
        16'h030: image = count_high_model;
        16'h104: begin
          image[0] = tdc.cal_done;
          image[1] = tdc.cal_busy;
          image[2] = tdc.tables_ready;
          image[25:16] = tdc.active_bank;
        end
        16'h208: begin
          image[0]   = servo.acq_busy;
          image[1]   = servo.acq_done;
          image[2]   = servo.acq_fail;
          image[6:4] = servo.acq_pass;
        end
        16'h220: image = servo.acq_freq_ppb;
        16'h224: image = servo.acq_phase;
        16'h310: image = {28'd0, servo.state, servo.locked};
        16'h314: image = servo.freq_ppb;
        16'h318: image = servo.phase_fs;
        16'h31C: image = {{8{servo.dco_word[23]}}, servo.dco_word};
        16'h320: image = servo.miss_count;
        16'h324: image = servo.outlier_count;
        16'h328: image = servo.lock_loss_count;
        16'h330: image = servo.epoch_count;
        16'h33C: image = {27'd0, switch_refused_model, 1'b0, servo.standby_state, servo.pilot_active};
        16'h340: image = servo.switch_count;
        16'h344: image = servo.standby_miss_count;
        16'h348: image = servo.offset_a;
        16'h34C: image = servo.offset_b;
        16'h40C: image = {16'd0, slot.offset_active};
        16'h410: image = slot.frame_number[31:0];
        16'h414: image = frame_high_model;
        16'h41C: image = {31'd0, slot.offset_pending};
        16'h504: image = {30'd0, fsync.fs_busy, fsync.fs_locked};
        16'h510: image = {fsync.fs_peak_count, fsync.fs_peak_offset};
        16'h514: image = fs_drop_model;
        16'h710: image = {dma.ring_wr[31:3], 3'd0};
        16'h728: image = {29'd0, dma.error_resp, dma.error};
        16'h72C: image = dma.error_addr[31:0];
        16'h730: image = {24'd0, dma.error_addr[39:32]};
        16'h734: image = dma.drop_ring;
        16'h738: image = dma.drop_buffer;
        16'h73C: image = dma.drop_bus;
        16'h740: image = {23'd0, dma.bursts_outstanding, 2'd0, dma.error, idle_model()};
        16'h6C0: image = stats.slips;
        16'h6C4: image = stats.lock_losses;
        16'h6D0: image = stats.hist_drops;
        16'h6D4: image = stats.pilots[0];
        16'h6D8: image = stats.pilots[1];
        16'h804: image = {30'd0, gate.waiting, gate.running};
        16'h918: image = {30'd0, sift.busy || decoy_busy(), sift.active};
        16'hA08: image = {29'd0, slot.decoy_enable, decoy.window_open, decoy.result_held};
        16'hA18: image = decoy.result_frames;
        16'hA1C: image = decoy.result_first[31:0];
        16'hA20: image = {16'd0, decoy.result_first[47:32]};
        16'hA24: image = decoy.overrun;
        default: begin
          for (int n = 0; n < DECOY_COUNTERS; n++) begin
            if (addr == 16'hA40 + 16'(4 * n)) image = decoy.result_counts[n];
          end
          for (int n = 0; n < SIFT_COUNTERS; n++) begin
            if (addr == 16'h940 + 16'(4 * n)) image = sift.counts[n];
          end
          for (int i = 0; i < NUM_DATA_INPUTS; i++) begin
            if (addr == 16'h640 + 16'(4 * i)) image = stats.count[i];
            if (addr == 16'h680 + 16'(4 * i)) image = stats.gated[i];
            if (addr == 16'h860 + 16'(4 * i)) image = gate.gates[i];
            if (addr == 16'h880 + 16'(4 * i)) image = gate.held[i];
            if (addr == 16'h8A0 + 16'(4 * i)) image = gate.late[i];
            if (addr == 16'h8C0 + 16'(4 * i)) image = gate.skipped[i];
          end
          for (int i = 0; i < NUM_INPUTS; i++) begin
            if (addr == 16'h080 + 16'(4 * i)) image = overflow_model[i];
            if (addr == 16'h0C0 + 16'(4 * i)) image = dead_time_model[i];
            if (addr == 16'h108 + 16'(4 * i)) image = {24'd0, tdc.span_taps[i]};
          end
        end
      endcase
      return image;
    endfunction

    // The value a stored register shows on its unit interface
    function logic has_interface_image(logic [APB_ADDR_W-1:0] addr);
      return addr != 16'h014;
    endfunction

    function logic [31:0] interface_image(logic [APB_ADDR_W-1:0] addr);
      logic [31:0] image;
      image = '0;
      case (addr)
        16'hA00: image = {30'd0, slot.decoy.qualify, slot.decoy.enable};
        16'hA04: image = {16'd0, slot.decoy.frames};
        16'hA10: image = {20'd0, decoy.table_addr};
        16'h008: image = {31'd0, tdc.run};
        16'h018: image = {23'd0, tdc.ch_en};
        16'h01C: image = {24'd0, tdc.dead_time};
        16'h020: image = tdc.preload[31:0];
        16'h024: image = {16'd0, tdc.preload[47:32]};
        16'h100: begin
          image[2] = tdc.cal_auto_swap;
          image[3] = tdc.cal_bg_enable;
          image[12:4] = tdc.cal_mask[CH_MASK_W-1:0];
          // Pilot B's select must follow bit 8; bit 13 reads 0, so a
          // mismatch shows as a wrong image
          image[13] = tdc.cal_mask[PILOT_B_INPUT]
              ^ (tdc.cal_mask[PILOT_INPUT] && tdc.ch_en[PILOT_B_INPUT]);
          image[20:16] = tdc.cal_hits_log2;
        end
        16'h130: image = {16'd0, tdc.table_input, 3'd0, tdc.table_bank, tdc.table_addr};
        // PERIOD_SLOTS is stored for reading back only
        16'h200: image = {servo.dwell_us, servo.span_ppm, 6'd0, mirror[addr][9:0]};
        16'h20C: image = {servo.acq_min_peak, 8'd0, servo.acq_ratio};
        16'h300: image = {servo.holdover_pilots, servo.bw_hz};
        16'h304: image = {19'd0, servo.dco_shift, 7'd0, servo.closed_loop};
        16'h308: image = servo.period;
        16'h30C: image = {servo.lock_win, servo.settle_limit, servo.lock_n};
        16'h32C: image = {8'd0, servo.photon_shift, servo.photon_count};
        16'h334: image = {29'd0, servo.auto_switch, servo.protect, servo.pilot_select};
        16'h338: image = {4'd0, servo.avg_log2, servo.qualify_n, servo.switch_misses};
        16'h400: image = {fsync.fs_frames, 5'd0, slot.marker_len, slot.len_pilots_m1};
        16'h404: image = {4'd0, slot.gate_end, 4'd0, slot.gate_start};
        16'h408: image = {16'd0, slot.ap_window};
        16'h418: image = {16'd0, slot.offset};
        16'h500: image = {16'd0, fsync.fs_accumulate, 6'd0, fsync.fs_all_offsets, fsync.fs_enable};
        16'h508: image = {8'd0, fsync.fs_ratio, fsync.fs_min_peak};
        16'h50C: image = {16'd0, fsync.fs_track_bad, fsync.fs_track_window};
        16'h700: image = dma.ring_base[31:0];
        16'h704: image = {24'd0, dma.ring_base[39:32]};
        16'h708: image = dma.ring_size;
        16'h70C: image = dma.ring_rd;
        16'h714: image = dma.wb_addr[31:0];
        16'h718: image = {24'd0, dma.wb_addr[39:32]};
        16'h71C: image = {31'd0, dma.wb_enable};
        16'h720: image = {16'd0, dma.irq_count};
        16'h724: image = {8'd0, dma.irq_timeout};
        16'h6C8: image = {21'd0, stats.resid_input, stats.resid_bin};
        16'h800: image = {8'd0, gate.mask, gate.offset, gate.pitch_log2, 3'd0, gate.enable};
        16'h808: image = {16'd0, gate.holdoff};
        16'h80C: image = {16'd0, gate.min_gap};
        16'h900: image = {20'd0, slot.sift.drop, 6'd0, slot.sift.squash, slot.sift.enable};
        16'h904: image = slot.sift.map;
        16'h908: image = {3'd0, slot.sift.early.stop, 4'd0, slot.sift.early.start};
        16'h90C: image = {3'd0, slot.sift.late.stop, 4'd0, slot.sift.late.start};
        16'h910: image = {3'd0, slot.sift.accept.stop, 4'd0, slot.sift.accept.start};
        16'h914: image = slot.sift.seed;
        default: begin
          for (int i = 0; i < NUM_INPUTS; i++) begin
            if (addr == 16'h040 + 16'(4 * i)) image = {18'd0, tdc.skew[i]};
          end
          for (int j = 0; j < 4; j++) begin
            if (addr == 16'h210 + 16'(4 * j)) begin
              for (int b = 0; b < 4; b++) image[8*b+:8] = servo.acq_template[4*j+b];
            end
          end
          for (int i = 0; i < 32; i++) begin
            if (addr == 16'h580 + 16'(4 * i)) image = fsync.marker[32*i+:32];
          end
          for (int i = 0; i < NUM_DATA_INPUTS; i++) begin
            if (addr == 16'h820 + 16'(4 * i)) image = {14'd0, gate.delay[i]};
            if (addr == 16'h840 + 16'(4 * i)) image = {16'd0, gate.width[i]};
          end
        end
      endcase
      return image;
    endfunction

    // Unit side
    task randomize_status();
      tdc.tables_ready = 1'($urandom);
      tdc.cal_done = 1'($urandom);
      tdc.cal_busy = 1'($urandom);
      tdc.active_bank = NUM_INPUTS'($urandom);
      for (int i = 0; i < NUM_INPUTS; i++) tdc.span_taps[i] = 8'($urandom);
      servo.acq_busy = 1'($urandom);
      servo.acq_done = 1'($urandom);
      servo.acq_fail = 1'($urandom);
      servo.acq_pass = 3'($urandom);
      servo.acq_freq_ppb = $urandom;
      servo.acq_phase = $urandom;
      servo.state = servo_state_e'($urandom_range(0, 6));
      servo.locked = 1'($urandom);
      servo.freq_ppb = $urandom;
      servo.phase_fs = $urandom;
      servo.dco_word = 24'($urandom);
      servo.miss_count = $urandom;
      servo.outlier_count = $urandom;
      servo.lock_loss_count = $urandom;
      servo.epoch_count = $urandom;
      servo.pilot_active = 1'($urandom);
      servo.standby_state = standby_state_e'($urandom_range(0, 2));
      servo.switch_count = $urandom;
      servo.standby_miss_count = $urandom;
      servo.offset_a = $urandom;
      servo.offset_b = $urandom;
      slot.frame_number = {16'($urandom), 32'($urandom)};
      slot.offset_active = 16'($urandom);
      slot.offset_pending = 1'($urandom);
      fsync.fs_locked = 1'($urandom);
      fsync.fs_busy = 1'($urandom);
      fsync.fs_peak_offset = 16'($urandom);
      fsync.fs_peak_count = 16'($urandom);
      dma.ring_wr = $urandom;
      dma.idle = 1'($urandom);
      dma.error = 1'($urandom);
      dma.error_resp = 2'($urandom);
      dma.error_addr = {8'($urandom), 32'($urandom)};
      dma.drop_ring = $urandom;
      dma.drop_buffer = $urandom;
      dma.drop_bus = $urandom;
      dma.bursts_outstanding = 5'($urandom);
      for (int i = 0; i < NUM_DATA_INPUTS; i++) begin
        stats.count[i] = $urandom;
        stats.gated[i] = $urandom;
      end
      stats.slips = $urandom;
      stats.lock_losses = $urandom;
      stats.hist_drops = $urandom;
      for (int p = 0; p < NUM_PILOTS; p++) stats.pilots[p] = $urandom;
      gate.running = 1'($urandom);
      gate.waiting = 1'($urandom);
      for (int i = 0; i < NUM_DATA_INPUTS; i++) begin
        gate.gates[i] = $urandom;
        gate.held[i] = $urandom;
        gate.late[i] = $urandom;
        gate.skipped[i] = $urandom;
      end
      sift.busy = 1'($urandom);
      sift.active = 1'($urandom);
      sift.run_seen = 1'($urandom);
      for (int n = 0; n < SIFT_COUNTERS; n++) sift.counts[n] = $urandom;
      slot.run_state = 1'($urandom);
      decoy.run_inside = 1'($urandom);
      slot.decoy_enable = 1'($urandom);
      decoy.result_held = 1'($urandom);
      decoy.window_open = 1'($urandom);
      decoy.result_frames = $urandom;
      decoy.result_first = {$urandom, $urandom};
      decoy.overrun = $urandom;
      for (int n = 0; n < DECOY_COUNTERS; n++) decoy.result_counts[n] = $urandom;
    endtask

    // The decoy counters hold the fall of the run state
    function logic decoy_busy();
      return !slot.run_state && decoy.run_inside;
    endfunction

    // Idle as firmware reads it: the DMA idle, the sifting unit empty and,
    // with RUN = 0, no record of the run in the decoy counters or at the
    // sifting unit's input
    function logic idle_model();
      return dma.idle && !sift.busy
          && (mirror[16'h008][0] || dma.error || !(sift.run_seen || decoy.run_inside));
    endfunction

    // Every bench task returns just after a falling edge
    task bus_idle();
      apb.psel = 1'b0;
      apb.penable = 1'b0;
      apb.pwrite = 1'b0;
      apb.paddr = '0;
      apb.pwdata = '0;
      apb.pstrb = '0;
      apb.pprot = '0;
    endtask

    task idle(int cycles);
      repeat (cycles) @(negedge bench.clk);
    endtask

    // One APB transfer, setup at the current falling edge. Sources set in
    // commit_* pulse in the cycle whose rising edge completes the transfer.
    task apb_transfer(input logic write, input logic [APB_ADDR_W-1:0] addr,
                      input logic [31:0] wdata, input logic [3:0] strobe, output logic [31:0] rdata,
                      output logic slverr, output int waits);
      apb.psel = 1'b1;
      apb.penable = 1'b0;
      apb.pwrite = write;
      apb.paddr = addr;
      apb.pwdata = wdata;
      apb.pstrb = write ? strobe : 4'h0;
      apb.pprot = 3'($urandom);
      if (!write && addr == 16'h02C) count_high_model = {16'd0, tdc.count[47:32]};
      if (!write && addr == 16'h410) frame_high_model = {16'd0, slot.frame_number[47:32]};
      @(negedge bench.clk);
      apb.penable = 1'b1;
      waits = 0;
      while (!(apb.pready && bench.rst_n)) begin
        @(negedge bench.clk);
        waits++;
      end
      rdata = apb.prdata;
      slverr = apb.pslverr;
      cause_source = cause_source | commit_cause;
      overflow_source = overflow_source | commit_overflow;
      dead_time_source = dead_time_source | commit_dead_time;
      fs_drop_source = fs_drop_source | commit_fs_drop;
      load_source = load_source | commit_load;
      refused_source = refused_source | commit_refused;
      drive_sources();
      @(negedge bench.clk);
      cause_source = cause_source & ~commit_cause;
      overflow_source = overflow_source & ~commit_overflow;
      dead_time_source = dead_time_source & ~commit_dead_time;
      fs_drop_source = fs_drop_source & ~commit_fs_drop;
      load_source = load_source & ~commit_load;
      refused_source = refused_source & ~commit_refused;
      drive_sources();
      commit_cause = '0;
      commit_overflow = '0;
      commit_dead_time = '0;
      commit_fs_drop = 1'b0;
      commit_load = 1'b0;
      commit_refused = 1'b0;
      bus_idle();
    endtask

    task apb_write(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] wdata,
                   input logic [3:0] strobe, output logic slverr);
      logic [31:0] unused_rdata;
      int waits;
      apb_transfer(1'b1, addr, wdata, strobe, unused_rdata, slverr, waits);
    endtask

    task apb_read(input logic [APB_ADDR_W-1:0] addr, output logic [31:0] rdata,
                  output logic slverr);
      int waits;
      apb_transfer(1'b0, addr, '0, 4'h0, rdata, slverr, waits);
    endtask

    // Write and read with the expected response
    task write_expect(logic [APB_ADDR_W-1:0] addr, logic [31:0] wdata, logic [3:0] strobe,
                      logic want_error);
      logic slverr;
      apb_write(addr, wdata, strobe, slverr);
      checks++;
      if (slverr !== want_error) begin
        fail($sformatf("write 0x%03h: PSLVERR %0b, expected %0b", addr, slverr, want_error));
      end
    endtask

    task read_expect(logic [APB_ADDR_W-1:0] addr, logic [31:0] want, string what);
      logic [31:0] rdata;
      logic slverr;
      apb_read(addr, rdata, slverr);
      checks++;
      if (slverr !== 1'b0) begin
        fail($sformatf("read 0x%03h (%s): unexpected PSLVERR", addr, what));
      end
      expect_equal($sformatf("read 0x%03h (%s)", addr, what), rdata, want);
    endtask

    function logic [31:0] strobe_mask(logic [3:0] strobe);
      return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
    endfunction

    // Error a write to a stored register should get, from the register table
    function logic write_refused(int index, logic [31:0] wdata, logic [3:0] strobe);
      logic [31:0] merged;
      case (regs[index].kind)
        KIND_GUARDED: return mirror[16'h008][0] || !idle_model();
        KIND_SKEW:
        return tdc.input_busy[(regs[index].addr - 16'h040) / 4]
            || merge.pending[(regs[index].addr - 16'h040) / 4];
        KIND_ARM: begin
          merged = (mirror[regs[index].addr] & ~strobe_mask(strobe)) |
              (wdata & strobe_mask(strobe));
          return |strobe[1:0] && merged[15:8] > mirror[16'h400][7:0];
        end
        default: return 1'b0;
      endcase
    endfunction

    // Write a stored register through the model, then check read and interface
    task write_stored(int index, logic [31:0] wdata, logic [3:0] strobe);
      logic [APB_ADDR_W-1:0] addr;
      logic refused;
      addr = regs[index].addr;
      refused = write_refused(index, wdata, strobe);
      write_expect(addr, wdata, strobe, refused);
      if (!refused) begin
        mirror[addr] = ((mirror[addr] & ~strobe_mask(strobe)) | (wdata & strobe_mask(strobe))) &
            regs[index].mask;
        if (regs[index].kind == KIND_ARM && |strobe[1:0]) arms_expected++;
        if (addr == 16'h914 && strobe != 4'h0) seed_mark_model = !seed_mark_model;
        if (shapes_records(addr) && strobe != 4'h0) config_writes_expected++;
      end
      read_expect(addr, stored_image(index), regs[index].name);
      if (has_interface_image(addr)) begin
        expect_equal({regs[index].name, " at its interface"}, interface_image(addr), mirror[addr]);
      end
      expect_equal({"seed mark after a write of ", regs[index].name}, 32'(slot.sift.seed_mark),
                   32'(seed_mark_model));
    endtask

    // Registers whose writes the slot map marks at its commit
    function logic shapes_records(logic [APB_ADDR_W-1:0] addr);
      return addr inside {16'h400, 16'h404, 16'h408, [16'h900 : 16'h914]};
    endfunction

    // Reset, with the bus idle unless told otherwise
    task apply_reset(int cycles);
      bench.rst_n = 1'b0;
      idle(cycles);
      bench.rst_n = 1'b1;
      reset_mirror();
      switch_refused_model = 1'b0;
      count_high_model = '0;
      frame_high_model = '0;
    endtask

    task clear_pulse_counts();
      foreach (pulse_count[i]) pulse_count[i] = 0;
    endtask

    task pulse_causes(logic [IRQ_W-1:0] causes, logic [NUM_INPUTS-1:0] overflow,
                      logic [NUM_INPUTS-1:0] dead_time);
      cause_source = causes;
      overflow_source = overflow;
      dead_time_source = dead_time;
      drive_sources();
      @(negedge bench.clk);
      cause_source = '0;
      overflow_source = '0;
      dead_time_source = '0;
      drive_sources();
    endtask

    // Reset values and access types of every register
    task test_reset_values();
      logic [31:0] rdata;
      logic slverr;
      $display("test reset_values");
      randomize_status();
      apply_reset(4);
      foreach (regs[i]) begin
        case (regs[i].kind)
          KIND_RW, KIND_GUARDED, KIND_SKEW, KIND_DELAY, KIND_ARM: begin
            read_expect(regs[i].addr, regs[i].reset, regs[i].name);
            if (has_interface_image(regs[i].addr)) begin
              expect_equal({regs[i].name, " at its interface after reset"}, interface_image(
                           regs[i].addr), regs[i].reset);
            end
          end
          KIND_WO, KIND_W1C: read_expect(regs[i].addr, 32'h0, regs[i].name);
          KIND_RO, KIND_DMA_ERR, KIND_PILOT_STAT: begin
            if (regs[i].addr == 16'h02C) continue;
            read_expect(regs[i].addr, status_image(regs[i].addr), regs[i].name);
          end
          default: ;
        endcase
      end

      // Status follows the unit whatever it shows
      repeat (3) begin
        randomize_status();
        foreach (regs[i]) begin
          if (regs[i].kind inside {KIND_RO, KIND_DMA_ERR, KIND_PILOT_STAT}
              && regs[i].addr != 16'h02C) begin
            read_expect(regs[i].addr, status_image(regs[i].addr), regs[i].name);
          end
        end
      end

      // Writes to read-only registers are refused and change nothing
      foreach (regs[i]) begin
        if (regs[i].kind == KIND_RO) begin
          write_expect(regs[i].addr, $urandom, 4'hF, 1'b1);
          if (regs[i].addr != 16'h02C) begin
            read_expect(regs[i].addr, status_image(regs[i].addr), regs[i].name);
          end
        end
      end
      apb_read(16'h02C, rdata, slverr);
      expect_equal("COUNT_LO PSLVERR", 32'(slverr), 0);
    endtask

    // Every stored register takes full and byte-strobed writes
    task test_access();
      $display("test access");
      apply_reset(3);
      dma.idle = 1'b1;
      sift.busy = 1'b0;
      slot.run_state = 1'b0;
      decoy.run_inside = 1'b0;
      sift.run_seen = 1'b0;
      foreach (regs[i]) begin
        if (!is_stored(regs[i].kind)) continue;
        if (regs[i].addr == 16'h008) continue;
        write_stored(i, $urandom, 4'hF);
        write_stored(i, $urandom, 4'($urandom));
        write_stored(i, 32'hFFFF_FFFF, 4'hF);
        write_stored(i, 32'h0, 4'($urandom));
      end

      // RUN last, as it guards the ring registers
      write_stored(find_reg(16'h008), 32'hFFFF_FFFF, 4'hE);
      write_stored(find_reg(16'h008), 32'h1, 4'h1);
      expect_equal("RUN to the slot map", 32'(slot.run), 1);

      // A refused write changes nothing, whatever its strobes
      write_stored(find_reg(16'h700), 32'hFFFF_FFFF, 4'hF);
      write_stored(find_reg(16'h71C), 32'h0000_0001, 4'h1);
      write_stored(find_reg(16'h008), 32'h0, 4'h1);
      expect_equal("RUN to the slot map", 32'(slot.run), 0);

      // Self-clearing and write-only bits read 0
      write_expect(16'h028, 32'hFFFF_FFFE, 4'hF, 1'b0);
      read_expect(16'h028, 32'h0, "TB_CTRL");
      write_expect(16'h034, 32'hFFFF_FFFE, 4'hF, 1'b0);
      read_expect(16'h034, 32'h0, "CNT_CTRL");
      write_expect(16'h204, 32'hFFFF_FFFC, 4'hF, 1'b0);
      read_expect(16'h204, 32'h0, "ACQ_CTRL");
    endtask

    // Unmapped and misaligned addresses
    task test_decode();
      logic [31:0] rdata;
      logic slverr;
      logic [APB_ADDR_W-1:0] addr;
      logic mapped;
      $display("test decode");
      apply_reset(2);
      clear_pulse_counts();
      for (int word = 0; word < 'h9C0 / 4; word++) begin
        addr = APB_ADDR_W'(4 * word);
        if (addr == 16'h134 || addr == 16'h6CC) continue;
        mapped = find_reg(addr) >= 0;
        apb_read(addr, rdata, slverr);
        checks++;
        if (slverr !== !mapped) begin
          fail($sformatf("read 0x%03h: PSLVERR %0b, mapped %0b", addr, slverr, mapped));
        end
        if (!mapped) begin
          write_expect(addr, $urandom, 4'hF, 1'b1);
        end
      end
      repeat (200) begin
        addr = APB_ADDR_W'($urandom);
        if (addr[1:0] == 2'b00 && (addr < 16'h800 || find_reg(addr) >= 0)) continue;
        write_expect(addr, $urandom, 4'($urandom), 1'b1);
        apb_read(addr, rdata, slverr);
        expect_equal($sformatf("read 0x%04h PSLVERR", addr), 32'(slverr), 1);
      end

      // A refused write changes nothing
      foreach (regs[i]) begin
        if (is_stored(regs[i].kind)) begin
          read_expect(regs[i].addr, stored_image(i), regs[i].name);
        end
      end
      expect_equal("table requests during decode", 32'(pulse_count[PULSE_TABLE]), 0);
      expect_equal("residual requests during decode", 32'(pulse_count[PULSE_RESID]), 0);
      expect_equal("snapshots during decode", 32'(pulse_count[PULSE_SNAPSHOT]), 0);
    endtask

    // Causes, mask, W1C and the set-wins rule
    task test_irq();
      logic [IRQ_W-1:0] causes;
      $display("test irq");
      apply_reset(2);
      write_expect(16'h014, CAUSE_ALL, 4'hF, 1'b0);
      idle(2);
      expect_equal("irq with no cause", 32'(bench.irq), 0);

      // Each source sets its own bit
      for (int bit_index = 0; bit_index < IRQ_W; bit_index++) begin
        if (bit_index == 4) begin
          for (int i = 0; i < NUM_INPUTS; i++) begin
            pulse_causes('0, NUM_INPUTS'(1) << i, '0);
            read_expect(16'h010, 32'h10, $sformatf("IRQ_CAUSE after overflow %0d", i));
            write_expect(16'h010, 32'h10, 4'h1, 1'b0);
          end
          pulse_causes('0, '0, '1);
          read_expect(16'h010, 32'h0, "IRQ_CAUSE after dead-time drops");
        end
        pulse_causes(IRQ_W'(1) << bit_index, '0, '0);
        idle(1);
        expect_equal($sformatf("irq after cause %0d", bit_index), 32'(bench.irq), 1);
        read_expect(16'h010, 32'(1) << bit_index, $sformatf("IRQ_CAUSE bit %0d", bit_index));
        write_expect(16'h010, 32'(1) << bit_index, 4'hF, 1'b0);
        read_expect(16'h010, 32'h0, "IRQ_CAUSE after clear");
        idle(1);
        expect_equal($sformatf("irq after clear %0d", bit_index), 32'(bench.irq), 0);
      end
      write_expect(16'h010, 32'hFFFF_FFFF, 4'hF, 1'b0);
      read_expect(16'h010, 32'h0, "IRQ_CAUSE after writing ones");

      // Mask
      pulse_causes('1, '0, '0);
      for (int bit_index = 0; bit_index < IRQ_W; bit_index++) begin
        write_expect(16'h014, 32'(1) << bit_index, 4'hF, 1'b0);
        idle(1);
        expect_equal("irq with one enable", 32'(bench.irq), 1);
        write_expect(16'h010, 32'(1) << bit_index, 4'hF, 1'b0);
        idle(1);
        expect_equal("irq with its cause cleared", 32'(bench.irq), 0);
      end
      write_expect(16'h014, 32'h0, 4'hF, 1'b0);
      idle(1);
      expect_equal("irq with no enable", 32'(bench.irq), 0);
      read_expect(16'h010, 32'h0, "IRQ_CAUSE after clears");

      // A set in the cycle of its clear wins
      write_expect(16'h014, CAUSE_ALL, 4'hF, 1'b0);
      for (int bit_index = 0; bit_index < IRQ_W; bit_index++) begin
        pulse_causes(IRQ_W'(1) << bit_index, '0, '0);
        commit_cause = IRQ_W'(1) << bit_index;
        write_expect(16'h010, 32'(1) << bit_index, 4'hF, 1'b0);
        read_expect(16'h010, 32'(1) << bit_index, "cause set in the cycle of its clear");
        expect_equal("irq after set-wins", 32'(bench.irq), 1);
        write_expect(16'h010, 32'(1) << bit_index, 4'hF, 1'b0);
        read_expect(16'h010, 32'h0, "cause cleared afterwards");
      end
      commit_overflow = 10'h200;
      write_expect(16'h010, 32'h10, 4'hF, 1'b0);
      read_expect(16'h010, 32'h10, "overflow set in the cycle of its clear");

      // A clear of one cause and a set of another in one cycle
      pulse_causes(IRQ_W'(1), '0, '0);
      commit_cause = IRQ_W'(2);
      write_expect(16'h010, 32'h11, 4'hF, 1'b0);
      read_expect(16'h010, 32'h2, "clear one, set another");

      // Byte strobes gate the clear
      pulse_causes(IRQ_W'(16'h0101), '0, '0);
      write_expect(16'h010, 32'hFFFF, 4'h2, 1'b0);
      read_expect(16'h010, 32'h3, "clear of byte 1 only");
      write_expect(16'h010, 32'hFFFF, 4'h1, 1'b0);
      read_expect(16'h010, 32'h0, "clear of byte 0");

      // Several causes together, and the mask read back
      causes = IRQ_W'($urandom);
      pulse_causes(causes, '0, '0);
      read_expect(16'h010, 32'(causes), "several causes");
      read_expect(16'h014, CAUSE_ALL, "IRQ_MASK");
      write_expect(16'h010, CAUSE_ALL, 4'hF, 1'b0);

      // The frame-sync drop pulse sets the same cause as the stats one
      fs_drop_source = 1'b1;
      drive_sources();
      @(negedge bench.clk);
      fs_drop_source = 1'b0;
      drive_sources();
      read_expect(16'h010, 32'(1) << IRQ_HIST_DROP, "HIST_DROP cause from frame sync");
      write_expect(16'h010, CAUSE_ALL, 4'hF, 1'b0);
    endtask

    // Drop counters and CNT_CTRL.CLEAR
    task check_counters(string when);
      for (int i = 0; i < NUM_INPUTS; i++) begin
        read_expect(16'h080 + 16'(4 * i), overflow_model[i], $sformatf("OVF_COUNT%0d %s", i, when));
        read_expect(16'h0C0 + 16'(4 * i), dead_time_model[i], $sformatf("DT_DROP%0d %s", i, when));
      end
    endtask

    task test_counters();
      $display("test counters");
      apply_reset(2);
      repeat (40) begin
        pulse_causes('0, NUM_INPUTS'($urandom), NUM_INPUTS'($urandom));
        if ($urandom_range(0, 3) == 0) idle(1);
      end
      check_counters("after random drops");

      // A clear in the cycle of an increment leaves 0
      commit_overflow  = '1;
      commit_dead_time = '1;
      write_expect(16'h034, 32'h1, 4'h1, 1'b0);
      overflow_model  = '0;
      dead_time_model = '0;
      check_counters("after a clear against an increment");

      // The cycle after the clear counts again
      pulse_causes('0, 10'h2AA, 10'h155);
      check_counters("after one increment");

      // CLEAR needs its bit and its strobe
      write_expect(16'h034, 32'h1, 4'hE, 1'b0);
      write_expect(16'h034, 32'hFFFF_FFFE, 4'hF, 1'b0);
      check_counters("after writes that do not clear");
      write_expect(16'h034, 32'h1, 4'hF, 1'b0);
      overflow_model  = '0;
      dead_time_model = '0;
      check_counters("after a clear");
    endtask

    // Saturation, from a preset near the top (the counters are forced there)
    task test_saturation();
      $display("test saturation");
      apply_reset(2);
      bench.preset = 1'b1;
      overflow_model = {NUM_INPUTS{PRESET_OVERFLOW}};
      dead_time_model = {NUM_INPUTS{PRESET_DEAD_TIME}};
      @(negedge bench.clk);
      bench.preset = 1'b0;
      @(negedge bench.clk);
      repeat (5) pulse_causes('0, '1, '1);
      check_counters("at saturation");
      expect_equal("saturated model", overflow_model[3], 32'hFFFF_FFFF);
    endtask

    // Self-clearing commands become single pulses
    task expect_pulses(string what, pulse_e pulse, int want);
      idle(2);
      expect_equal({what, " pulses"}, 32'(pulse_count[pulse]), 32'(want));
    endtask

    task test_pulses();
      logic [31:0] cal_word;
      $display("test pulses");
      apply_reset(2);
      clear_pulse_counts();

      write_expect(16'h028, 32'h1, 4'h1, 1'b0);
      expect_pulses("LOAD", PULSE_LOAD, 1);
      write_expect(16'h028, 32'h1, 4'hE, 1'b0);
      write_expect(16'h028, 32'hFFFF_FFFE, 4'hF, 1'b0);
      expect_pulses("LOAD without bit or strobe", PULSE_LOAD, 1);
      write_expect(16'h028, 32'h1, 4'hF, 1'b0);
      write_expect(16'h028, 32'h1, 4'hF, 1'b0);
      expect_pulses("LOAD twice back to back", PULSE_LOAD, 3);

      // START takes the fields written with it
      cal_word = 32'h000B_0A50;
      write_expect(16'h100, cal_word | 32'h1, 4'hF, 1'b0);
      expect_pulses("START", PULSE_CAL_START, 1);
      expect_equal("CH_MASK seen with START", 32'(start_mask_seen), 32'h0A5);
      expect_equal("HITS_LOG2 seen with START", 32'(start_hits_seen), 32'h0B);
      read_expect(16'h100, cal_word, "CAL_CTRL after START");
      cal_word = 32'h000B_1A50;
      write_expect(16'h018, 32'h1FF, 4'hF, 1'b0);
      write_expect(16'h100, cal_word | 32'h1, 4'hF, 1'b0);
      expect_pulses("START with pilot B off", PULSE_CAL_START, 2);
      expect_equal("CH_MASK bit 8 seen with pilot B off", 32'(start_mask_seen), 32'h1A5);
      write_expect(16'h018, 32'h3FF, 4'hF, 1'b0);
      write_expect(16'h100, cal_word | 32'h1, 4'hF, 1'b0);
      expect_pulses("START with both pilots", PULSE_CAL_START, 3);
      expect_equal("CH_MASK bit 8 seen with START", 32'(start_mask_seen), 32'h3A5);
      read_expect(16'h100, cal_word, "CAL_CTRL after START with both pilots");
      write_expect(16'h100, cal_word | 32'h2, 4'hF, 1'b0);
      expect_pulses("SWAP", PULSE_CAL_SWAP, 1);
      expect_pulses("START after SWAP", PULSE_CAL_START, 3);
      write_expect(16'h100, cal_word | 32'h3, 4'hE, 1'b0);
      expect_pulses("SWAP without strobe", PULSE_CAL_SWAP, 1);
      read_expect(16'h100, cal_word, "CAL_CTRL after a write without byte 0");

      write_expect(16'h204, 32'h1, 4'h1, 1'b0);
      expect_pulses("ACQ START", PULSE_ACQ_START, 1);
      write_expect(16'h204, 32'h2, 4'h1, 1'b0);
      expect_pulses("ACQ ABORT", PULSE_ACQ_ABORT, 1);
      write_expect(16'h204, 32'h3, 4'h1, 1'b0);
      expect_pulses("ACQ START and ABORT", PULSE_ACQ_START, 2);
      expect_pulses("ACQ ABORT with START", PULSE_ACQ_ABORT, 2);

      write_expect(16'h304, 32'h0000_0503, 4'h3, 1'b0);
      expect_pulses("RESTART", PULSE_RESTART, 1);
      read_expect(16'h304, 32'h0000_0501, "SERVO_CTRL after RESTART");

      write_expect(16'h70C, 32'h0000_1238, 4'hF, 1'b0);
      idle(2);
      expect_equal("RING_RD at the DMA", dma.ring_rd, 32'h1238);
      write_expect(16'h70C, 32'h0000_5678, 4'h0, 1'b0);
      idle(2);
      expect_equal("RING_RD at the DMA without strobes", dma.ring_rd, 32'h1238);

      write_expect(16'h728, 32'h1, 4'h1, 1'b0);
      expect_pulses("DMA_ERR clear", PULSE_ERROR_CLEAR, 1);
      write_expect(16'h728, 32'h6, 4'h1, 1'b0);
      expect_pulses("DMA_ERR write of RESP only", PULSE_ERROR_CLEAR, 1);

      write_expect(16'h418, 32'h0000_0123, 4'h3, 1'b0);
      expect_pulses("OFFSET_ARM", PULSE_OFFSET_ARM, 1);
      expect_equal("offset seen with the arm", 32'(arm_offset_seen), 32'h123);

      expect_pulses("LOAD at the end", PULSE_LOAD, 3);
      expect_pulses("table requests", PULSE_TABLE, 0);
    endtask

    // Table window
    task table_access(input logic write, input logic [31:0] wdata, output logic [31:0] rdata,
                      output logic slverr, output int waits);
      int requests_before;
      requests_before = table_requests;
      table_acked = 1'b0;
      apb_transfer(write, 16'h134, wdata, 4'hF, rdata, slverr, waits);
      expect_equal("requests per TBL_DATA access", 32'(table_requests - requests_before), 1);
      checks++;
      if (!table_acked) fail("PREADY before the table answered");
    endtask

    task test_table();
      logic [31:0] rdata;
      logic slverr;
      int waits;
      int max_waits;
      logic [INPUT_W-1:0] input_id;
      logic bank;
      logic [7:0] addr;
      logic [12:0] value;
      logic refuse;
      $display("test table");
      apply_reset(2);
      tdc.active_bank = '0;

      // Walk a shadow bank across the wrap, writing then reading back
      write_stored(find_reg(16'h130), {16'd0, 4'd3, 3'd0, 1'b1, 8'd188}, 4'hF);
      for (int k = 0; k < 6; k++) begin
        value = 13'($urandom);
        table_access(1'b1, {19'($urandom), value}, rdata, slverr, waits);
        expect_equal("table write PSLVERR", 32'(slverr), 0);
        expect_equal("table entry written", 32'(table_model[3][1][(188+k)%192]), 32'(value));
        mirror[16'h130] = {16'd0, 4'd3, 3'd0, 1'b1, 8'((188 + k + 1) % 192)};
        read_expect(16'h130, mirror[16'h130], "TBL_ADDR after a write");
      end
      write_stored(find_reg(16'h130), {16'd0, 4'd3, 3'd0, 1'b1, 8'd188}, 4'h1);
      for (int k = 0; k < 6; k++) begin
        table_access(1'b0, 32'hFFFF_FFFF, rdata, slverr, waits);
        expect_equal("table read PSLVERR", 32'(slverr), 0);
        expect_equal("table read", rdata, 32'(table_model[3][1][(188+k)%192]));
      end
      mirror[16'h130] = {16'd0, 4'd3, 3'd0, 1'b1, 8'd2};
      read_expect(16'h130, mirror[16'h130], "TBL_ADDR after reads");

      // Refusals leave ADDR where it was
      write_stored(find_reg(16'h130), {16'd0, 4'd3, 3'd0, 1'b0, 8'd10}, 4'hF);
      table_access(1'b1, 32'h1, rdata, slverr, waits);
      expect_equal("write to the active bank PSLVERR", 32'(slverr), 1);
      read_expect(16'h130, mirror[16'h130], "TBL_ADDR after a refused write");
      table_access(1'b0, 32'h0, rdata, slverr, waits);
      expect_equal("read of the active bank PSLVERR", 32'(slverr), 0);
      expect_equal("read of the active bank", rdata, 32'(table_model[3][0][10]));
      mirror[16'h130] = {16'd0, 4'd3, 3'd0, 1'b0, 8'd11};
      read_expect(16'h130, mirror[16'h130], "TBL_ADDR after the read");
      write_stored(find_reg(16'h130), {16'd0, 4'd10, 3'd0, 1'b1, 8'd5}, 4'hF);
      table_access(1'b0, 32'h0, rdata, slverr, waits);
      expect_equal("INPUT 10 PSLVERR", 32'(slverr), 1);
      write_stored(find_reg(16'h130), {16'd0, 4'd2, 3'd0, 1'b1, 8'd192}, 4'hF);
      table_access(1'b1, 32'h0, rdata, slverr, waits);
      expect_equal("ADDR 192 PSLVERR", 32'(slverr), 1);
      read_expect(16'h130, mirror[16'h130], "TBL_ADDR after refusals");

      // Random accesses with the full range of answer delays
      max_waits = 0;
      repeat (120) begin
        input_id = 4'($urandom_range(0, 11));
        bank = 1'($urandom);
        addr = 8'($urandom_range(0, 195));
        write_stored(find_reg(16'h130), {16'd0, input_id, 3'd0, bank, addr}, 4'hF);
        if ($urandom_range(0, 5) == 0) tdc.active_bank = NUM_INPUTS'($urandom);
        value = 13'($urandom);
        if ($urandom_range(0, 1) == 1) begin
          refuse = input_id >= INPUT_W'(NUM_INPUTS) || addr > 191
              || (tdc.active_bank[input_id] == bank);
          table_access(1'b1, {19'd0, value}, rdata, slverr, waits);
          expect_equal("random table write PSLVERR", 32'(slverr), 32'(refuse));
          if (!refuse)
            expect_equal("random table write", 32'(table_model[input_id][bank][addr]), 32'(value));
        end else begin
          refuse = input_id >= INPUT_W'(NUM_INPUTS) || addr > 191;
          table_access(1'b0, 32'h0, rdata, slverr, waits);
          expect_equal("random table read PSLVERR", 32'(slverr), 32'(refuse));
          if (!refuse)
            expect_equal("random table read", rdata, 32'(table_model[input_id][bank][addr]));
        end
        if (!refuse) mirror[16'h130][7:0] = (addr == 8'd191) ? 8'd0 : addr + 8'd1;
        read_expect(16'h130, mirror[16'h130], "TBL_ADDR after a random access");
        if (waits > max_waits) max_waits = waits;
      end
      checks++;
      if (max_waits < int'(TABLE_DELAY_MAX)) begin
        fail($sformatf("table answers never waited long (at most %0d wait states)", max_waits));
      end
    endtask

    // Ring registers refused while running or busy
    task test_ring_guard();
      logic [APB_ADDR_W-1:0] guarded_regs[6] = '{
          16'h700,
          16'h704,
          16'h708,
          16'h714,
          16'h718,
          16'h71C
      };
      $display("test ring_guard");
      apply_reset(2);
      sift.busy = 1'b0;
      slot.run_state = 1'b0;
      decoy.run_inside = 1'b0;
      sift.run_seen = 1'b0;
      for (int case_index = 0; case_index < 4; case_index++) begin
        dma.idle = case_index[0];
        write_stored(find_reg(16'h008), {31'd0, case_index[1]}, 4'hF);
        foreach (guarded_regs[k]) begin
          write_stored(find_reg(guarded_regs[k]), $urandom, 4'hF);
        end
        write_stored(find_reg(16'h70C), $urandom, 4'hF);
      end
      write_stored(find_reg(16'h008), 32'h0, 4'hF);
      dma.idle = 1'b1;
      foreach (guarded_regs[k]) write_stored(find_reg(guarded_regs[k]), 32'hFFFF_FFFF, 4'hF);
      expect_equal("RING_BASE at the DMA", dma.ring_base[31:0], 32'hFFFF_FF00);
      expect_equal("RING_BASE high at the DMA", 32'(dma.ring_base[39:32]), 32'hFF);
      expect_equal("WB_ADDR at the DMA", dma.wb_addr[31:0], 32'hFFFF_FFF8);
      write_stored(find_reg(16'h008), 32'h1, 4'hF);
      foreach (guarded_regs[k]) write_stored(find_reg(guarded_regs[k]), 32'h0, 4'hF);
      expect_equal("RING_BASE kept while running", dma.ring_base[31:0], 32'hFFFF_FF00);
      write_stored(find_reg(16'h008), 32'h0, 4'hF);
    endtask

    // OFFSET_ARM against the LEN written in FRAME_CFG
    task test_offset_arm();
      logic [7:0] len_m1;
      $display("test offset_arm");
      apply_reset(2);
      clear_pulse_counts();
      arms_expected = 0;
      foreach (len_m1_values[k]) begin
        len_m1 = len_m1_values[k];
        write_stored(find_reg(16'h400), {8'd64, 5'd0, 11'd1024, len_m1}, 4'hF);
        write_stored(find_reg(16'h418), {16'd0, len_m1, 8'hFF}, 4'h3);
        expect_equal("offset LEN - 1 armed", 32'(arm_offset_seen), {16'd0, len_m1, 8'hFF});
        if (len_m1 != 8'hFF) begin
          write_stored(find_reg(16'h418), {16'd0, len_m1 + 8'd1, 8'h00}, 4'h3);
          write_stored(find_reg(16'h418), 32'hFFFF, 4'h3);
        end
        write_stored(find_reg(16'h418), 32'h0, 4'h3);
        write_stored(find_reg(16'h418), {16'd0, 8'($urandom), 8'($urandom)}, 4'($urandom));
      end
      idle(2);
      expect_equal("arm pulses", 32'(pulse_count[PULSE_OFFSET_ARM]), 32'(arms_expected));

      // A shorter frame makes the armed value too large only for new writes
      write_stored(find_reg(16'h400), {8'd64, 5'd0, 11'd1024, 8'hFF}, 4'hF);
      write_stored(find_reg(16'h418), 32'h8000, 4'h3);
      write_stored(find_reg(16'h400), {8'd64, 5'd0, 11'd1024, 8'h00}, 4'hF);
      read_expect(16'h418, 32'h8000, "OFFSET_ARM kept after FRAME_CFG shrinks");
      write_stored(find_reg(16'h418), 32'h0012, 4'h1);
      write_stored(find_reg(16'h418), 32'h0012, 4'h3);
    endtask

    // COUNT and FRAME_NUM high halves come from the low read
    task test_latched_halves();
      logic [31:0] low;
      logic [31:0] high;
      logic slverr;
      logic [47:0] count_before;
      logic [47:0] seen;
      $display("test latched_halves");
      apply_reset(2);
      read_expect(16'h030, 32'h0, "COUNT_HI before any COUNT_LO read");
      read_expect(16'h414, 32'h0, "FRAME_NUM_HI before any FRAME_NUM_LO read");
      tdc.count = 48'h1234_FFFF_FFF0;
      count_running = 1'b1;
      repeat (4) begin
        count_before = tdc.count;
        apb_read(16'h02C, low, slverr);
        idle($urandom_range(0, 12));
        apb_read(16'h030, high, slverr);
        seen = {high[15:0], low};
        checks++;
        if (high[31:16] != 0 || seen - count_before > 48'd3) begin
          fail($sformatf("COUNT read 0x%012h, count was 0x%012h at the LO setup", seen, count_before
               ));
        end
        apb_read(16'h030, low, slverr);
        expect_equal("COUNT_HI read twice", low, high);
      end
      count_running = 1'b0;

      // Only a COUNT_LO read latches, so reads of other registers and of
      // COUNT_HI itself leave the half taken with the low word
      tdc.count = 48'h0042_FFFF_FFFC;
      count_running = 1'b1;
      apb_read(16'h02C, low, slverr);
      idle(10);
      read_expect(16'h000, 32'h4142_514B, "ID between the halves");
      read_expect(16'h030, 32'h0042, "COUNT_HI across a carry");
      read_expect(16'h030, 32'h0042, "COUNT_HI read again");
      count_running = 1'b0;
      read_expect(16'h02C, tdc.count[31:0], "COUNT_LO, count stopped");
      read_expect(16'h030, 32'h0043, "COUNT_HI after the carry");

      slot.frame_number = 48'hABCD_0000_0005;
      read_expect(16'h410, 32'h0000_0005, "FRAME_NUM_LO");
      slot.frame_number = 48'h1111_2222_3333;
      read_expect(16'h414, 32'h0000_ABCD, "FRAME_NUM_HI from the LO read");
      read_expect(16'h410, 32'h2222_3333, "FRAME_NUM_LO again");
      read_expect(16'h414, 32'h0000_1111, "FRAME_NUM_HI again");
    endtask

    // Reset in mid-transfer and a transfer in the first cycle after reset
    task test_reset_mid();
      logic [31:0] rdata;
      logic slverr;
      int waits;
      $display("test reset_mid");
      apply_reset(2);
      dma.idle = 1'b1;

      // Reset in the setup cycle: the requester holds the transfer through it
      write_stored(find_reg(16'h01C), 32'h33, 4'hF);
      apb.psel = 1'b1;
      apb.pwrite = 1'b1;
      apb.paddr = 16'h01C;
      apb.pwdata = 32'h44;
      apb.pstrb = 4'hF;
      bench.rst_n = 1'b0;
      @(negedge bench.clk);
      apb.penable = 1'b1;
      idle(3);
      bench.rst_n = 1'b1;
      reset_mirror();
      while (!apb.pready) @(negedge bench.clk);
      expect_equal("held write PSLVERR", 32'(apb.pslverr), 0);
      @(negedge bench.clk);
      bus_idle();
      mirror[16'h01C] = 32'h44;
      read_expect(16'h01C, 32'h44, "DEAD_TIME written after the reset");
      read_expect(16'h018, 32'h1FF, "CH_EN at reset value");

      // Reset in the access cycle that PREADY would have ended
      write_stored(find_reg(16'h020), 32'h1111_1111, 4'hF);
      apb.psel   = 1'b1;
      apb.pwrite = 1'b1;
      apb.paddr  = 16'h020;
      apb.pwdata = 32'h2222_2222;
      apb.pstrb  = 4'hF;
      @(negedge bench.clk);
      apb.penable = 1'b1;
      bench.rst_n = 1'b0;
      #0;
      expect_equal("PREADY in the reset cycle", 32'(apb.pready), 0);
      @(negedge bench.clk);
      bench.rst_n = 1'b1;
      bus_idle();
      reset_mirror();
      read_expect(16'h020, 32'h0, "PRELOAD_LO not written by the cut transfer");

      // Requester reset too, and a write in the first cycle after reset
      write_stored(find_reg(16'h014), 32'h5, 4'hF);
      bench.rst_n = 1'b0;
      bus_idle();
      idle(2);
      bench.rst_n = 1'b1;
      reset_mirror();
      write_stored(find_reg(16'h014), 32'h1234, 4'hF);
      bench.rst_n = 1'b0;
      idle(1);
      bench.rst_n = 1'b1;
      reset_mirror();
      read_expect(16'h014, 32'h0, "IRQ_MASK read in the first cycle after reset");

      // Reset while the table window waits for its answer
      table_min_delay = 30;
      table_max_delay = 40;
      write_stored(find_reg(16'h130), {16'd0, 4'd1, 3'd0, 1'b1, 8'd7}, 4'hF);
      tdc.active_bank = '0;
      apb.psel = 1'b1;
      apb.pwrite = 1'b0;
      apb.paddr = 16'h134;
      @(negedge bench.clk);
      apb.penable = 1'b1;
      idle(2);
      bench.rst_n = 1'b0;
      bus_idle();
      idle(2);
      bench.rst_n = 1'b1;
      reset_mirror();
      table_min_delay = 0;
      table_max_delay = TABLE_DELAY_MAX;
      read_expect(16'h130, 32'h0, "TBL_ADDR after a reset in the window");
      table_access(1'b0, 32'h0, rdata, slverr, waits);
      expect_equal("table read after the reset PSLVERR", 32'(slverr), 0);
      expect_equal("table read after the reset", rdata, 32'(table_model[0][0][0]));

      // Pulses and causes never survive a reset
      pulse_causes(15'h7FFF, '1, '1);
      bench.rst_n = 1'b0;
      idle(1);
      bench.rst_n = 1'b1;
      reset_mirror();
      overflow_model  = '0;
      dead_time_model = '0;
      read_expect(16'h010, 32'h0, "IRQ_CAUSE after reset");
      check_counters("after reset");
    endtask

    // RESID_DATA read at the address in the mirror, which then steps the bin
    task resid_read_step();
      logic [31:0] rdata;
      logic slverr;
      int waits;
      int requests_before;
      logic [2:0] input_id;
      logic [7:0] bin;
      input_id = mirror[16'h6C8][10:8];
      bin = mirror[16'h6C8][7:0];
      requests_before = resid_requests;
      resid_acked = 1'b0;
      apb_transfer(1'b0, 16'h6CC, 32'h0, 4'h0, rdata, slverr, waits);
      expect_equal("requests per RESID_DATA read", 32'(resid_requests - requests_before), 1);
      checks++;
      if (!resid_acked) fail("PREADY before the residual window answered");
      expect_equal("RESID_DATA read PSLVERR", 32'(slverr), 0);
      expect_equal($sformatf("RESID_DATA input %0d bin %0d", input_id, bin), rdata,
                   resid_model[input_id][bin]);
      mirror[16'h6C8][7:0] = bin + 8'd1;
    endtask

    // Stats registers: snapshot command, counters, the residual window
    task test_stats();
      logic [31:0] rdata;
      logic slverr;
      int waits;
      $display("test stats");
      apply_reset(2);
      clear_pulse_counts();

      // SNAPSHOT needs its bit and its strobe, and reads 0
      write_expect(16'h600, 32'h1, 4'h1, 1'b0);
      expect_pulses("SNAPSHOT", PULSE_SNAPSHOT, 1);
      write_expect(16'h600, 32'h1, 4'hE, 1'b0);
      write_expect(16'h600, 32'hFFFF_FFFE, 4'hF, 1'b0);
      expect_pulses("SNAPSHOT without bit or strobe", PULSE_SNAPSHOT, 1);
      write_expect(16'h600, 32'h1, 4'hF, 1'b0);
      write_expect(16'h600, 32'h1, 4'hF, 1'b0);
      expect_pulses("SNAPSHOT twice back to back", PULSE_SNAPSHOT, 3);
      read_expect(16'h600, 32'h0, "STATS_CTRL");

      // Counters follow the unit, and refuse writes
      repeat (3) begin
        randomize_status();
        for (int i = 0; i < NUM_DATA_INPUTS; i++) begin
          read_expect(16'h640 + 16'(4 * i), stats.count[i], $sformatf("STATS_COUNT%0d", i));
          read_expect(16'h680 + 16'(4 * i), stats.gated[i], $sformatf("STATS_GATED%0d", i));
        end
        read_expect(16'h6C0, stats.slips, "STATS_SLIPS");
        read_expect(16'h6C4, stats.lock_losses, "STATS_LOCK_LOSS");
        for (int p = 0; p < NUM_PILOTS; p++) begin
          read_expect(16'h6D4 + 16'(4 * p), stats.pilots[p], $sformatf("STATS_PILOT%0d", p));
        end
      end
      write_expect(16'h6D8, 32'h1, 4'hF, 1'b1);
      write_expect(16'h640, 32'h1, 4'hF, 1'b1);
      write_expect(16'h6C4, 32'h1, 4'hF, 1'b1);
      write_expect(16'h6CC, 32'h1, 4'hF, 1'b1);
      expect_equal("residual requests from a refused write", 32'(pulse_count[PULSE_RESID]), 0);

      // Window walk across the bin wrap, with long answers
      write_stored(find_reg(16'h6C8), 32'hFFFF_F5FD, 4'hF);
      read_expect(16'h6C8, 32'h5FD, "RESID_ADDR masked");
      repeat (6) begin
        resid_read_step();
        read_expect(16'h6C8, mirror[16'h6C8], "RESID_ADDR after a read");
      end
      expect_equal("RESID_ADDR input kept across the wrap", mirror[16'h6C8], 32'h503);
      max_resid_waits();

      // Byte strobes on RESID_ADDR
      write_stored(find_reg(16'h6C8), 32'h0000_0712, 4'h2);
      write_stored(find_reg(16'h6C8), 32'h0000_0034, 4'h1);
      resid_read_step();

      // Reset while the window waits, then a read in the first cycle after it
      resid_max_delay = 30;
      write_stored(find_reg(16'h6C8), 32'h0000_0210, 4'hF);
      apb.psel   = 1'b1;
      apb.pwrite = 1'b0;
      apb.paddr  = 16'h6CC;
      @(negedge bench.clk);
      apb.penable = 1'b1;
      idle(2);
      bench.rst_n = 1'b0;
      bus_idle();
      idle(1);
      bench.rst_n = 1'b1;
      reset_mirror();
      resid_max_delay = RESID_DELAY_MAX;
      idle(32);
      resid_read_step();
      expect_equal("RESID_ADDR steps from reset", mirror[16'h6C8], 32'h1);
      read_expect(16'h6C8, 32'h1, "RESID_ADDR after the read");
      bench.rst_n = 1'b0;
      idle(1);
      bench.rst_n = 1'b1;
      reset_mirror();
      resid_read_step();

      // Snapshot cause
      write_expect(16'h014, 32'h4000, 4'hF, 1'b0);
      pulse_causes(IRQ_W'(16'h4000), '0, '0);
      idle(1);
      expect_equal("irq after the snapshot cause", 32'(bench.irq), 1);
      read_expect(16'h010, 32'h4000, "SNAPSHOT cause");
      write_expect(16'h010, 32'h4000, 4'h2, 1'b0);
      read_expect(16'h010, 32'h0, "SNAPSHOT cause cleared");
    endtask

    // CH_STAT and the skew write it guards. The status is sampled a cycle
    // before the setup phase, so each change is given two cycles to settle.
    task test_skew_guard();
      int input_id;
      logic [31:0] skew_before;
      $display("test skew_guard");
      apply_reset(2);
      read_expect(16'h038, 32'h3FF, "CH_STAT after reset");
      repeat (12) begin
        input_id = $urandom_range(0, NUM_INPUTS - 1);
        skew_before = stored_image(find_reg(16'h040 + 16'(4 * input_id)));
        if ($urandom_range(0, 1) == 0) tdc.input_busy[input_id] = 1'b1;
        else merge.pending[input_id] = 1'b1;
        if ($urandom_range(0, 1) == 0) tdc.input_busy[$urandom_range(0, NUM_INPUTS-1)] = 1'b1;
        idle(2);
        read_expect(16'h038, status_image(16'h038), "CH_STAT with busy inputs");
        write_expect(16'h040 + 16'(4 * input_id), $urandom, 4'hF, 1'b1);
        read_expect(16'h040 + 16'(4 * input_id), skew_before, "SKEW after a refused write");
        expect_equal("skew at the unit after a refused write", 32'(tdc.skew[input_id]),
                     skew_before[13:0]);
        tdc.input_busy = '0;
        merge.pending  = '0;
        idle(2);
        read_expect(16'h038, 32'h3FF, "CH_STAT with every input idle");
        write_stored(find_reg(16'h040 + 16'(4 * input_id)), $urandom, 4'($urandom));
      end
    endtask

    // Exact cycle of the skew guard at the unit's ports. The calibration's
    // busy bits arrive already registered and count in the setup cycle, and
    // the merge's pending bits count in the cycle before it. Each bit is set
    // for one cycle only, before the setup (bit 0) or in it (bit 1).
    task skew_window(int input_id, logic [1:0] busy_at, logic [1:0] pending_at, logic want_busy,
                     string what);
      logic [APB_ADDR_W-1:0] addr;
      int index;
      logic [31:0] value;
      logic [31:0] rdata;
      logic slverr;
      int waits;
      addr  = 16'h040 + 16'(4 * input_id);
      index = find_reg(addr);
      value = $urandom;

      for (int access = 0; access < 2; access ++) begin
        tdc.input_busy[input_id] = busy_at[0];
        merge.pending[input_id]  = pending_at[0];
        idle(1);
        tdc.input_busy[input_id] = busy_at[1];
        merge.pending[input_id]  = pending_at[1];
        fork
          begin
            @(negedge bench.clk);
            tdc.input_busy = '0;
            merge.pending  = '0;
          end
        join_none
        checks++;
        if (access == 0) begin
          apb_transfer(1'b0, 16'h038, '0, 4'h0, rdata, slverr, waits);
          expect_equal($sformatf("CH_STAT, %s", what), rdata,
                       32'h3FF & ~(32'(want_busy) << input_id));
        end else begin
          apb_transfer(1'b1, addr, value, 4'hF, rdata, slverr, waits);
          expect_equal($sformatf("SKEW PSLVERR, %s", what), 32'(slverr), 32'(want_busy));
          if (!want_busy) mirror[addr] = value & regs[index].mask;
        end
        idle(1);
      end
      read_expect(addr, stored_image(index), $sformatf("SKEW, %s", what));
      expect_equal($sformatf("skew at the unit, %s", what), 32'(tdc.skew[input_id]),
                   32'(mirror[addr][13:0]));
    endtask

    task test_skew_timing();
      int input_id;
      $display("test skew_timing");
      apply_reset(2);
      repeat (4) begin
        input_id = $urandom_range(0, NUM_INPUTS - 1);
        skew_window(input_id, 2'b10, 2'b00, 1'b1, "calibration busy in the setup cycle");
        skew_window(input_id, 2'b01, 2'b00, 1'b0, "calibration busy the cycle before");
        skew_window(input_id, 2'b00, 2'b01, 1'b1, "merge pending the cycle before");
        skew_window(input_id, 2'b00, 2'b10, 1'b0, "merge pending in the setup cycle");
      end
    endtask

    // Histogram drop counters and their cause
    task fs_drop_pulses(int count);
      repeat (count) begin
        fs_drop_source = 1'b1;
        drive_sources();
        @(negedge bench.clk);
        fs_drop_source = 1'b0;
        drive_sources();
        if ($urandom_range(0, 1) == 0) idle(1);
      end
    endtask

    task test_hist_drop();
      int pulses;
      $display("test hist_drop");
      apply_reset(2);
      read_expect(16'h514, 32'h0, "FS_HIST_DROP after reset");
      write_expect(16'h014, 32'(1) << IRQ_HIST_DROP, 4'hF, 1'b0);

      // STATS_HIST_DROP shows the unit's snapshot and refuses writes
      repeat (3) begin
        randomize_status();
        read_expect(16'h6D0, stats.hist_drops, "STATS_HIST_DROP");
      end
      write_expect(16'h6D0, 32'h0, 4'hF, 1'b1);
      read_expect(16'h6D0, stats.hist_drops, "STATS_HIST_DROP after a refused write");

      // Frame-sync drops count one each, back to back or apart
      pulses = $urandom_range(5, 40);
      fs_drop_pulses(pulses);
      read_expect(16'h514, 32'(pulses), "FS_HIST_DROP after drops");
      expect_equal("irq after a frame-sync drop", 32'(bench.irq), 1);
      read_expect(16'h010, 32'(1) << IRQ_HIST_DROP, "HIST_DROP cause");
      write_expect(16'h010, 32'(1) << IRQ_HIST_DROP, 4'h2, 1'b0);
      write_expect(16'h514, 32'h0, 4'hF, 1'b1);
      read_expect(16'h514, 32'(pulses), "FS_HIST_DROP after a refused write");

      // Setting ENABLE from 0 clears it, also against a drop in that cycle
      commit_fs_drop = 1'b1;
      write_stored(find_reg(16'h500), 32'h0000_0801, 4'hF);
      read_expect(16'h514, 32'h0, "FS_HIST_DROP after ENABLE set against a drop");
      fs_drop_pulses(3);
      read_expect(16'h514, 32'h3, "FS_HIST_DROP counting again");

      // A write that leaves ENABLE at 1, or misses its strobe, keeps the count
      write_stored(find_reg(16'h500), 32'h0000_0803, 4'hF);
      read_expect(16'h514, 32'h3, "FS_HIST_DROP after ENABLE written while set");
      write_stored(find_reg(16'h500), 32'h0000_0800, 4'hF);
      write_stored(find_reg(16'h500), 32'h0000_0001, 4'h2);
      read_expect(16'h514, 32'h3, "FS_HIST_DROP after writes that do not set ENABLE");
      write_stored(find_reg(16'h500), 32'h0000_0001, 4'h1);
      read_expect(16'h514, 32'h0, "FS_HIST_DROP after ENABLE set");

      // The count stays at the top
      bench.preset  = 1'b1;
      fs_drop_model = PRESET_FS_DROP;
      @(negedge bench.clk);
      bench.preset = 1'b0;
      @(negedge bench.clk);
      fs_drop_pulses(6);
      read_expect(16'h514, 32'hFFFF_FFFF, "FS_HIST_DROP saturated");

      // Reset clears it
      apply_reset(1);
      read_expect(16'h514, 32'h0, "FS_HIST_DROP after reset");
      write_expect(16'h010, CAUSE_ALL, 4'hF, 1'b0);
    endtask

    task max_resid_waits();
      logic [31:0] rdata;
      logic slverr;
      int waits;
      int max_waits;
      max_waits = 0;
      repeat (40) begin
        write_stored(find_reg(16'h6C8), $urandom, 4'hF);
        resid_acked = 1'b0;
        apb_transfer(1'b0, 16'h6CC, 32'h0, 4'h0, rdata, slverr, waits);
        expect_equal("random RESID_DATA", rdata,
                     resid_model[mirror[16'h6C8][10:8]][mirror[16'h6C8][7:0]]);
        mirror[16'h6C8][7:0] = mirror[16'h6C8][7:0] + 8'd1;
        if (waits > max_waits) max_waits = waits;
      end
      checks++;
      if (max_waits < 20) fail($sformatf("residual answers never waited long (%0d)", max_waits));
    endtask

    // TBL_DATA read at the address in the mirror
    task table_read_step();
      logic [31:0] rdata;
      logic slverr;
      int waits;
      logic [INPUT_W-1:0] input_id;
      logic bank;
      logic [7:0] addr;
      logic refuse;
      input_id = mirror[16'h130][15:12];
      bank = mirror[16'h130][8];
      addr = mirror[16'h130][7:0];
      refuse = input_id >= INPUT_W'(NUM_INPUTS) || addr > 191;
      table_access(1'b0, 32'h0, rdata, slverr, waits);
      expect_equal("TBL_DATA read PSLVERR", 32'(slverr), 32'(refuse));
      if (!refuse) begin
        expect_equal("TBL_DATA read", rdata, 32'(table_model[input_id][bank][addr]));
        mirror[16'h130][7:0] = (addr == 8'd191) ? 8'd0 : addr + 8'd1;
      end
    endtask

    // One DECOY_TBL_DATA access, refused while ENABLE as written is set or
    // was set in the cycle before or a counted frame is open, and otherwise
    // stepping ADDR
    task decoy_table_step();
      logic [31:0] rdata;
      logic [31:0] wdata;
      logic slverr;
      logic refused;
      int unsigned addr;
      refused = decoy_enable_written || decoy_enable_last || slot.decoy_enable;
      addr = mirror[16'hA10] & 32'hFFF;
      if ($urandom_range(0, 1) == 0) begin
        wdata = $urandom;
        write_expect(16'hA14, wdata, 4'($urandom), refused);
        if (!refused) decoy_table_model[addr] = wdata;
      end else begin
        apb_read(16'hA14, rdata, slverr);
        expect_equal("DECOY_TBL_DATA PSLVERR", 32'(slverr), 32'(refused));
        if (!refused) begin
          expect_equal("DECOY_TBL_DATA read", rdata, decoy_table_model.exists(addr
                       ) ? decoy_table_model[addr] : 32'h0);
        end
      end
      if (!refused) mirror[16'hA10] = (addr + 1) & 32'hFFF;
      expect_equal("DECOY_TBL_ADDR at its interface", 32'(decoy.table_addr), mirror[16'hA10]);
    endtask

    // DECOY_CTRL written with ENABLE = 1 and then 0, a TBL_DATA access
    // behind them, and one commit swept from two cycles before the first
    // write's access cycle to four after the second, or a commit in every
    // cycle. The expected answer comes from the cycles alone: ENABLE as
    // written is 1 from a1 + 1 to a0 for the access cycles a1 and a0 of the
    // two writes, a commit in cycle c shows in COUNTING from c + 2, and the
    // access with setup cycle s is refused when ENABLE was 1 in s or s - 1
    // or COUNTING is 1 in s.
    task decoy_commit_case(logic every, int gap, int behind, int offset, logic write);
      int a1;
      int a0;
      int s;
      int commit;
      logic refused;
      logic slverr;
      logic [31:0] rdata;
      logic [31:0] wdata;
      int waits;
      int unsigned addr;
      string commit_text;
      string case_name;

      decoy_commit_every = 1'b0;
      decoy_commit_at = -1;
      decoy_committed = 1'b0;
      decoy_counting_next = 1'b0;
      idle(3);
      expect_equal("COUNTING before the case", 32'(slot.decoy_enable), 0);

      a1 = bench.cycle + 3;
      commit = a1 + offset;
      decoy_commit_every = every;
      decoy_commit_at = every ? -1 : commit;
      idle(2);
      write_expect(16'hA00, 32'h1, 4'h1, 1'b0);
      idle(gap);
      write_expect(16'hA00, 32'h0, 4'h1, 1'b0);
      a0 = a1 + 2 + gap;
      idle(behind);
      s = bench.cycle;
      expect_equal("setup cycle of the access", 32'(s), 32'(a0 + 1 + behind));

      refused = written_between(s, a1, a0) || written_between(s - 1, a1, a0);
      if (every) begin
        refused = refused || written_between(s - 2, a1, a0);
      end else begin
        refused = refused || (written_between(commit, a1, a0) && s >= commit + 2);
      end

      commit_text = every ? "in every cycle" : $sformatf("in %0d", commit);
      case_name = $sformatf("ENABLE written in cycles %0d and %0d, commit %s, setup in %0d", a1, a0,
                            commit_text, s);
      addr = mirror[16'hA10] & 32'hFFF;
      wdata = $urandom;
      apb_transfer(write, 16'hA14, wdata, 4'hF, rdata, slverr, waits);
      checks++;
      if (slverr !== refused || waits != (refused ? 0 : 2)) begin
        fail($sformatf(
             "DECOY_TBL_DATA %s, %s: PSLVERR %0b after %0d waits, expected %0b",
             write ? "write" : "read",
             case_name,
             slverr,
             waits,
             refused
             ));
      end
      if (!refused) begin
        if (write) begin
          decoy_table_model[addr] = wdata;
        end else begin
          expect_equal("DECOY_TBL_DATA read", rdata, decoy_table_model.exists(addr
                       ) ? decoy_table_model[addr] : 32'h0);
        end
        mirror[16'hA10] = (addr + 1) & 32'hFFF;
      end
      expect_equal("DECOY_TBL_ADDR at its interface", 32'(decoy.table_addr), mirror[16'hA10]);
    endtask

    function logic written_between(int cycle, int a1, int a0);
      return cycle >= a1 + 1 && cycle <= a0;
    endfunction

    task test_decoy_commit();
      $display("test decoy_commit");
      apply_reset(2);
      slot.run_state = 1'b0;
      decoy.run_inside = 1'b0;
      bench.decoy_meetings = 0;
      decoy_commit_model = 1'b1;
      for (int gap = 0; gap <= 2; gap++) begin
        for (int behind = 0; behind <= 4; behind++) begin
          for (int write = 0; write < 2; write++) begin
            for (int offset = -2; offset <= gap + 6; offset++) begin
              decoy_commit_case(1'b0, gap, behind, offset, 1'(write));
            end
            decoy_commit_case(1'b1, gap, behind, 0, 1'(write));
          end
        end
      end
      decoy_commit_model = 1'b0;
      slot.decoy_enable  = 1'b0;
      expect_equal("table accesses that met COUNTING", 32'(bench.decoy_meetings), 0);
    endtask

    // Random mix of accesses against the mirror
    task test_random();
      int index;
      logic [31:0] rdata;
      logic slverr;
      $display("test random (%0d transfers)", transfers);
      apply_reset(2);
      bench.decoy_meetings = 0;
      clear_pulse_counts();
      config_writes_expected = 0;
      for (int n = 0; n < transfers; n++) begin
        index = $urandom_range(0, regs.size() - 1);
        if ($urandom_range(0, 7) == 0) randomize_status();
        if ($urandom_range(0, 5) == 0)
          pulse_causes('0, NUM_INPUTS'($urandom), NUM_INPUTS'($urandom));
        case (regs[index].kind)
          KIND_RW, KIND_GUARDED, KIND_SKEW, KIND_DELAY, KIND_ARM: begin
            write_stored(index, $urandom, 4'($urandom));
          end
          KIND_RO: begin
            if (regs[index].addr inside {16'h02C, 16'h030}) continue;
            if ($urandom_range(0, 1) == 0) begin
              read_expect(regs[index].addr, status_image(regs[index].addr), regs[index].name);
            end else begin
              write_expect(regs[index].addr, $urandom, 4'hF, 1'b1);
            end
          end
          KIND_TABLE: begin
            table_read_step();
          end
          KIND_RESID: begin
            resid_read_step();
          end
          KIND_DECOY_TABLE: begin
            decoy_table_step();
          end
          default: begin
            apb_read(regs[index].addr, rdata, slverr);
            expect_equal({regs[index].name, " PSLVERR"}, 32'(slverr), 0);
          end
        endcase
        idle($urandom_range(0, 2));
      end
      foreach (regs[i]) begin
        if (is_stored(regs[i].kind)) read_expect(regs[i].addr, stored_image(i), regs[i].name);
      end
      expect_equal("config write pulses", 32'(pulse_count[PULSE_CONFIG_WRITE]),
                   32'(config_writes_expected));
      expect_equal("table accesses that met COUNTING", 32'(bench.decoy_meetings), 0);
    endtask

    // A PILOT_SEL or PILOT_SWITCH_CFG write with its setup in cycle s shows
    // at the servo from cycle s + 3, and SWITCH pulses in cycle s + 3 only
    task pilot_write_timing(logic [APB_ADDR_W-1:0] addr, logic [31:0] wdata, logic [3:0] strobe);
      string name;
      logic [31:0] old_value;
      logic [31:0] new_value;
      logic want_switch;
      int index;
      index = find_reg(addr);
      name = regs[index].name;
      old_value = mirror[addr];
      new_value = ((old_value & ~strobe_mask(strobe)) | (wdata & strobe_mask(strobe))) &
          regs[index].mask;
      want_switch = addr == 16'h334 && strobe[0] && wdata[3];
      apb.psel = 1'b1;
      apb.penable = 1'b0;
      apb.pwrite = 1'b1;
      apb.paddr = addr;
      apb.pwdata = wdata;
      apb.pstrb = strobe;
      expect_equal({name, " at the servo in the setup cycle"}, interface_image(addr), old_value);
      @(negedge bench.clk);
      apb.penable = 1'b1;
      expect_equal({name, " PREADY in the access cycle"}, 32'(apb.pready), 1);
      expect_equal({name, " PSLVERR"}, 32'(apb.pslverr), 0);
      expect_equal({name, " at the servo in cycle s + 1"}, interface_image(addr), old_value);
      expect_equal({name, " switch request in cycle s + 1"}, 32'(servo.switch_request), 0);
      @(negedge bench.clk);
      bus_idle();
      expect_equal({name, " at the servo in cycle s + 2"}, interface_image(addr), old_value);
      expect_equal({name, " switch request in cycle s + 2"}, 32'(servo.switch_request), 0);
      @(negedge bench.clk);
      expect_equal({name, " at the servo in cycle s + 3"}, interface_image(addr), new_value);
      expect_equal({name, " switch request in cycle s + 3"}, 32'(servo.switch_request),
                   32'(want_switch));
      @(negedge bench.clk);
      expect_equal({name, " switch request in cycle s + 4"}, 32'(servo.switch_request), 0);
      mirror[addr] = new_value;
      read_expect(addr, new_value, name);
    endtask

    // One-cycle pulses of the servo's side, from a falling edge
    task pulse_load(logic active);
      servo.pilot_active = active;
      load_source = 1'b1;
      drive_sources();
      @(negedge bench.clk);
      load_source = 1'b0;
      drive_sources();
      mirror[16'h334][0] = active;
    endtask

    task pulse_refused();
      refused_source = 1'b1;
      drive_sources();
      @(negedge bench.clk);
      refused_source = 1'b0;
      drive_sources();
    endtask

    // PILOT_SEL, PILOT_SWITCH_CFG, PILOT_STAT and the second pilot's status
    task test_pilot();
      int switches;
      $display("test pilot");
      apply_reset(2);
      clear_pulse_counts();
      servo.pilot_active = 1'b0;
      expect_equal("PILOT_SEL at the servo after reset", interface_image(16'h334), 32'h4);
      expect_equal("PILOT_SWITCH_CFG at the servo after reset", interface_image(16'h338),
                   32'h0801_0004);

      // Timing, and SWITCH only with its bit and its strobe
      pilot_write_timing(16'h334, 32'h0000_000B, 4'h1);
      pilot_write_timing(16'h334, 32'h0000_0008, 4'hE);
      pilot_write_timing(16'h334, 32'hFFFF_FFF6, 4'h1);
      pilot_write_timing(16'h334, 32'h0000_000C, 4'h0);
      pilot_write_timing(16'h338, $urandom, 4'hF);
      pilot_write_timing(16'h338, $urandom, 4'($urandom));
      pilot_write_timing(16'h338, 32'hFFFF_FFFF, 4'hF);
      pilot_write_timing(16'h338, 32'h0, 4'hF);
      expect_pulses("SWITCH", PULSE_SWITCH, 1);
      read_expect(16'h334, 32'h6, "PILOT_SEL reads SWITCH as 0");

      // Back-to-back requests each pulse once
      write_expect(16'h334, 32'h0000_000E, 4'h1, 1'b0);
      write_expect(16'h334, 32'h0000_000E, 4'h1, 1'b0);
      expect_pulses("SWITCH twice", PULSE_SWITCH, 3);
      switches = pulse_count[PULSE_SWITCH];

      // The servo loads SELECT, and the other fields stay
      pulse_load(1'b1);
      read_expect(16'h334, mirror[16'h334], "PILOT_SEL after a load of B");
      expect_equal("SELECT at the servo after a load of B", 32'(servo.pilot_select), 1);
      pulse_load(1'b1);
      pulse_load(1'b0);
      read_expect(16'h334, mirror[16'h334], "PILOT_SEL after a load of A");
      idle(1);
      expect_equal("SELECT at the servo after a load of A", 32'(servo.pilot_select), 0);

      // A load in the cycle a write is taken: SELECT from the servo, the
      // other fields as written
      servo.pilot_active = 1'b1;
      commit_load = 1'b1;
      write_expect(16'h334, 32'h0000_0002, 4'hF, 1'b0);
      mirror[16'h334] = 32'h3;
      read_expect(16'h334, 32'h3, "PILOT_SEL after a load of B against a write of A");
      servo.pilot_active = 1'b0;
      commit_load = 1'b1;
      write_expect(16'h334, 32'h0000_0005, 4'h1, 1'b0);
      mirror[16'h334] = 32'h4;
      read_expect(16'h334, 32'h4, "PILOT_SEL after a load of A against a write of B");
      servo.pilot_active = 1'b1;
      commit_load = 1'b1;
      write_expect(16'h334, 32'h0000_0008, 4'h1, 1'b0);
      mirror[16'h334] = 32'h1;
      read_expect(16'h334, 32'h1, "PILOT_SEL after a load against a SWITCH write");
      expect_pulses("SWITCH written in the cycle of a load", PULSE_SWITCH, switches + 1);

      // A write without strobes in the cycle of a load
      servo.pilot_active = 1'b0;
      commit_load = 1'b1;
      write_expect(16'h334, 32'h0000_000F, 4'h0, 1'b0);
      mirror[16'h334][0] = 1'b0;
      read_expect(16'h334, mirror[16'h334], "PILOT_SEL after a load against a write without strobes");

      // SWITCH_REFUSED: set by the servo, cleared only by a 1 with its strobe
      randomize_status();
      read_expect(16'h33C, status_image(16'h33C), "PILOT_STAT before a refusal");
      pulse_refused();
      read_expect(16'h33C, status_image(16'h33C), "PILOT_STAT after a refusal");
      expect_equal("SWITCH_REFUSED model", 32'(switch_refused_model), 1);
      write_expect(16'h33C, 32'hFFFF_FFEF, 4'hF, 1'b0);
      read_expect(16'h33C, status_image(16'h33C), "PILOT_STAT after writing 0 to REFUSED");
      write_expect(16'h33C, 32'h0000_0010, 4'hE, 1'b0);
      read_expect(16'h33C, status_image(16'h33C), "PILOT_STAT after a clear without strobe");
      expect_equal("SWITCH_REFUSED still set", 32'(switch_refused_model), 1);
      write_expect(16'h33C, 32'hFFFF_FFFF, 4'h1, 1'b0);
      read_expect(16'h33C, status_image(16'h33C), "PILOT_STAT after a clear");
      expect_equal("SWITCH_REFUSED cleared", 32'(switch_refused_model), 0);

      // A refusal in the cycle of its clear leaves it set
      pulse_refused();
      commit_refused = 1'b1;
      write_expect(16'h33C, 32'h0000_0010, 4'h1, 1'b0);
      read_expect(16'h33C, status_image(16'h33C), "PILOT_STAT after a set against a clear");
      expect_equal("SWITCH_REFUSED set against a clear", 32'(switch_refused_model), 1);
      commit_refused = 1'b1;
      write_expect(16'h33C, 32'h0000_0000, 4'h1, 1'b0);
      write_expect(16'h33C, 32'h0000_0010, 4'h1, 1'b0);
      read_expect(16'h33C, status_image(16'h33C), "PILOT_STAT cleared afterwards");
      expect_equal("SWITCH_REFUSED cleared afterwards", 32'(switch_refused_model), 0);

      // Status and counts follow the servo, and refuse writes
      repeat (4) begin
        randomize_status();
        for (int addr = 'h33C; addr <= 'h34C; addr += 4) begin
          read_expect(APB_ADDR_W'(addr), status_image(APB_ADDR_W'(addr)), "second pilot status");
        end
      end
      for (int addr = 'h340; addr <= 'h34C; addr += 4) begin
        write_expect(APB_ADDR_W'(addr), $urandom, 4'hF, 1'b1);
      end

      // The switch cause
      write_expect(16'h014, 32'(1) << IRQ_PILOT_SWITCH, 4'hF, 1'b0);
      pulse_causes(IRQ_W'(1) << IRQ_PILOT_SWITCH, '0, '0);
      idle(1);
      expect_equal("irq after a switch", 32'(bench.irq), 1);
      read_expect(16'h010, 32'h0008_0000, "IRQ_CAUSE after a switch");
      write_expect(16'h010, 32'h0008_0000, 4'h4, 1'b0);
      read_expect(16'h010, 32'h0, "IRQ_CAUSE after clearing PILOT_SWITCH");

      // Reset returns the settings, the servo's copies and the flag
      write_stored(find_reg(16'h334), 32'h3, 4'hF);
      write_stored(find_reg(16'h338), 32'h0123_4567, 4'hF);
      pulse_refused();
      apply_reset(2);
      read_expect(16'h334, 32'h4, "PILOT_SEL after reset");
      read_expect(16'h338, 32'h0801_0004, "PILOT_SWITCH_CFG after reset");
      read_expect(16'h33C, status_image(16'h33C), "PILOT_STAT after reset");
      expect_equal("SWITCH_REFUSED after reset", 32'(switch_refused_model), 0);
      expect_equal("PILOT_SEL at the servo after reset", interface_image(16'h334), 32'h4);
      expect_equal("PILOT_SWITCH_CFG at the servo after reset", interface_image(16'h338),
                   32'h0801_0004);
      expect_pulses("SWITCH after reset", PULSE_SWITCH, switches + 1);
    endtask

    // Config write pulses: one per taken write with a strobe to FRAME_CFG,
    // GATE_CFG, AP_WINDOW or a SIFT setting, and a decoy write pulse for
    // DECOY_CTRL and DECOY_CFG, in the cycle its value shows, the same value
    // included, and none for other registers or refused writes
    task test_config_write();
      $display("test config_write");
      apply_reset(2);
      clear_pulse_counts();
      foreach (regs[i]) begin
        if (!(regs[i].addr inside {16'h400, 16'h404, 16'h408, 16'h500, 16'h508, 16'h50C, 16'h580,
                                   [16'h900 : 16'h914], 16'hA00, 16'hA04}) || !is_stored(
                regs[i].kind
            )) begin
          continue;
        end
        gate_write_timing(i, $urandom, 4'hF);
        gate_write_timing(i, mirror[regs[i].addr], 4'hF);
        gate_write_timing(i, $urandom, 4'($urandom));
        gate_write_timing(i, $urandom, 4'h0);
      end
      clear_pulse_counts();
      write_expect(16'h918, 32'h3, 4'hF, 1'b1);
      write_expect(16'h940, 32'h0, 4'hF, 1'b1);
      write_expect(16'h40C, 32'h0, 4'hF, 1'b1);
      idle(2);
      expect_equal("config write pulses of refused writes", 32'(pulse_count[PULSE_CONFIG_WRITE]),
                   0);
      write_expect(16'hA08, 32'h0, 4'hF, 1'b1);
      expect_equal("decoy write pulse after a refused write", 32'(slot.decoy_write), 0);
      idle(1);
      expect_equal("decoy write pulse after a refused write", 32'(slot.decoy_write), 0);
    endtask

    // A write with its setup in cycle s shows on the gate interface from
    // cycle s + 2, and not in cycle s + 1
    task gate_write_timing(int index, logic [31:0] wdata, logic [3:0] strobe);
      logic [APB_ADDR_W-1:0] addr;
      logic [31:0] old_value;
      logic [31:0] new_value;
      addr = regs[index].addr;
      old_value = mirror[addr];
      new_value = ((old_value & ~strobe_mask(strobe)) | (wdata & strobe_mask(strobe))) &
          regs[index].mask;
      apb.psel = 1'b1;
      apb.penable = 1'b0;
      apb.pwrite = 1'b1;
      apb.paddr = addr;
      apb.pwdata = wdata;
      apb.pstrb = strobe;
      expect_equal({regs[index].name, " at its interface in the setup cycle"}, interface_image(addr
                   ), old_value);
      @(negedge bench.clk);
      apb.penable = 1'b1;
      expect_equal({regs[index].name, " PREADY in the access cycle"}, 32'(apb.pready), 1);
      expect_equal({regs[index].name, " PSLVERR"}, 32'(apb.pslverr), 0);
      expect_equal({regs[index].name, " at its interface in cycle s + 1"}, interface_image(addr),
                   old_value);
      expect_equal({regs[index].name, " config write pulse in cycle s + 1"}, 32'(slot.config_write),
                   0);
      expect_equal({regs[index].name, " decoy write pulse in cycle s + 1"}, 32'(slot.decoy_write),
                   0);
      @(negedge bench.clk);
      bus_idle();
      expect_equal({regs[index].name, " at its interface in cycle s + 2"}, interface_image(addr),
                   new_value);
      expect_equal({regs[index].name, " config write pulse in cycle s + 2"}, 32'(slot.config_write),
                   32'(shapes_records(addr) && strobe != 4'h0));
      expect_equal({regs[index].name, " decoy write pulse in cycle s + 2"}, 32'(slot.decoy_write),
                   32'(addr inside {16'hA00, 16'hA04} && strobe != 4'h0));
      @(negedge bench.clk);
      expect_equal({regs[index].name, " config write pulse in cycle s + 3"}, 32'(slot.config_write),
                   0);
      expect_equal({regs[index].name, " decoy write pulse in cycle s + 3"}, 32'(slot.decoy_write),
                   0);
      mirror[addr] = new_value;
      read_expect(addr, stored_image(index), regs[index].name);
    endtask

    // Gate generator registers: interface timing, sign extension, status,
    // counts and the GATE_LATE cause
    task test_gate();
      logic [31:0] want;
      $display("test gate");
      apply_reset(2);
      foreach (regs[i]) begin
        if (regs[i].addr < 16'h800 || regs[i].addr >= 16'h900 || !is_stored(regs[i].kind)) continue;
        gate_write_timing(i, $urandom, 4'hF);
        gate_write_timing(i, $urandom, 4'($urandom));
        gate_write_timing(i, 32'hFFFF_FFFF, 4'hF);
        gate_write_timing(i, $urandom, 4'($urandom));
      end

      // GATE_DELAY reads sign-extended from bit 17, and takes byte 2 alone
      for (int i = 0; i < NUM_DATA_INPUTS; i++) begin
        write_stored(find_reg(16'h820 + 16'(4 * i)), 32'h0002_0000, 4'hF);
        read_expect(16'h820 + 16'(4 * i), 32'hFFFE_0000, $sformatf("GATE_DELAY%0d negative", i));
        write_stored(find_reg(16'h820 + 16'(4 * i)), 32'h0001_0000, 4'h4);
        read_expect(16'h820 + 16'(4 * i), 32'h0001_0000, $sformatf("GATE_DELAY%0d byte 2", i));
        write_stored(find_reg(16'h820 + 16'(4 * i)), 32'h0003_FFFF, 4'hF);
        read_expect(16'h820 + 16'(4 * i), 32'hFFFF_FFFF, $sformatf("GATE_DELAY%0d of -1", i));
        expect_equal($sformatf("GATE_DELAY%0d at its interface", i), 32'(gate.delay[i]),
                     32'h3_FFFF);
      end

      // Status and counts follow the unit and refuse writes
      repeat (3) begin
        randomize_status();
        read_expect(16'h804, {30'd0, gate.waiting, gate.running}, "GATE_STAT");
        for (int i = 0; i < NUM_DATA_INPUTS; i++) begin
          read_expect(16'h860 + 16'(4 * i), gate.gates[i], $sformatf("GATE_GATES%0d", i));
          read_expect(16'h880 + 16'(4 * i), gate.held[i], $sformatf("GATE_HELD%0d", i));
          read_expect(16'h8A0 + 16'(4 * i), gate.late[i], $sformatf("GATE_LATE%0d", i));
          read_expect(16'h8C0 + 16'(4 * i), gate.skipped[i], $sformatf("GATE_SKIPPED%0d", i));
        end
      end
      write_expect(16'h804, 32'h3, 4'hF, 1'b1);
      write_expect(16'h860, 32'h0, 4'hF, 1'b1);
      write_expect(16'h89C, 32'h0, 4'h1, 1'b1);
      write_expect(16'h8BC, 32'h0, 4'h8, 1'b1);
      read_expect(16'h8BC, gate.late[7], "GATE_LATE7 after a refused write");
      write_expect(16'h8DC, 32'h0, 4'hF, 1'b1);
      read_expect(16'h8DC, gate.skipped[7], "GATE_SKIPPED7 after a refused write");

      // Holes in the window
      for (int addr = 'h810; addr < 'h820; addr += 4) begin
        write_expect(APB_ADDR_W'(addr), $urandom, 4'hF, 1'b1);
      end
      write_expect(16'h802, 32'h1, 4'hF, 1'b1);
      write_expect(16'h8E0, 32'h1, 4'hF, 1'b1);
      read_expect(16'h800, mirror[16'h800], "GATE_CTRL after writes to holes");

      // A late pulse sets its cause in the next cycle and raises irq a cycle later
      write_expect(16'h014, 32'(1) << IRQ_GATE_LATE, 4'hF, 1'b0);
      read_expect(16'h010, 32'h0, "IRQ_CAUSE before a late pulse");
      gate.late_pulse = 1'b1;
      @(negedge bench.clk);
      gate.late_pulse = 1'b0;
      expect_equal("GATE_LATE cause in the cycle after the pulse", 32'(dut.irq_cause), 32'h1_0000);
      expect_equal("irq in the cycle after the pulse", 32'(bench.irq), 0);
      @(negedge bench.clk);
      expect_equal("irq two cycles after the pulse", 32'(bench.irq), 1);
      read_expect(16'h010, 32'h1_0000, "GATE_LATE cause");
      write_expect(16'h010, 32'h1_0000, 4'h3, 1'b0);
      read_expect(16'h010, 32'h1_0000, "GATE_LATE cause after a clear without byte 2");
      write_expect(16'h010, 32'h1_0000, 4'h4, 1'b0);
      want = 32'h0;
      read_expect(16'h010, want, "GATE_LATE cause cleared");
      idle(1);
      expect_equal("irq after the clear", 32'(bench.irq), 0);
      write_expect(16'h014, 32'h0, 4'hF, 1'b0);
    endtask

    // Sifting registers: interface timing, the seed mark, status and counts,
    // and BUSY and the record path's run state in idle and the ring guard
    task test_sift();
      logic [31:0] rdata;
      logic slverr;
      logic mark;
      $display("test sift");
      apply_reset(2);
      sift.busy = 1'b0;
      slot.run_state = 1'b0;
      decoy.run_inside = 1'b0;
      sift.run_seen = 1'b0;
      dma.idle = 1'b1;
      foreach (regs[i]) begin
        if (regs[i].addr < 16'h900 || !is_stored(regs[i].kind)) continue;
        gate_write_timing(i, $urandom, 4'hF);
        gate_write_timing(i, $urandom, 4'($urandom));
        gate_write_timing(i, 32'hFFFF_FFFF, 4'hF);
        gate_write_timing(i, 32'h0, 4'($urandom));
      end

      // The seed mark toggles on every SIFT_SEED write with a strobe, also of
      // the same seed, and on no other write
      mark = slot.sift.seed_mark;
      for (int n = 0; n < 12; n++) begin
        logic [3:0] strobe;
        strobe = n < 4 ? 4'(1) << n : 4'($urandom);
        write_expect(16'h914, mirror[16'h914], strobe, 1'b0);
        if (strobe != 4'h0) mark = !mark;
        expect_equal($sformatf("seed mark after write %0d", n), 32'(slot.sift.seed_mark),
                     32'(mark));
      end
      write_expect(16'h914, 32'h0, 4'h0, 1'b0);
      expect_equal("seed mark after a write with no strobe", 32'(slot.sift.seed_mark), 32'(mark));
      read_expect(16'h914, mirror[16'h914], "SIFT_SEED after a write with no strobe");
      write_expect(16'h918, 32'h3, 4'hF, 1'b1);
      write_expect(16'h940, 32'h0, 4'hF, 1'b1);
      write_expect(16'h900, mirror[16'h900], 4'hF, 1'b0);
      expect_equal("seed mark after other writes", 32'(slot.sift.seed_mark), 32'(mark));
      seed_mark_model = mark;

      // Reset values reach the slot map, mark included
      apply_reset(2);
      expect_equal("seed mark after reset", 32'(slot.sift.seed_mark), 0);
      expect_equal("ENABLE after reset", 32'(slot.sift.enable), 0);
      expect_equal("DROP after reset", 32'(slot.sift.drop), 32'h7);

      // Status and counts follow the unit and refuse writes of any strobe
      repeat (4) begin
        randomize_status();
        read_expect(16'h918, {30'd0, sift.busy || decoy_busy(), sift.active}, "SIFT_STAT");
        for (int n = 0; n < SIFT_COUNTERS; n++) begin
          read_expect(16'h940 + 16'(4 * n), sift.counts[n], $sformatf("SIFT_COUNT%0d", n));
          write_expect(16'h940 + 16'(4 * n), $urandom, 4'($urandom_range(1, 15)), 1'b1);
          read_expect(16'h940 + 16'(4 * n), sift.counts[n], $sformatf(
                      "SIFT_COUNT%0d after a refused write", n));
        end
        write_expect(16'h918, $urandom, 4'h1, 1'b1);
      end

      // Holes in the window
      for (int addr = 'h91C; addr < 'h940; addr += 4) begin
        write_expect(APB_ADDR_W'(addr), $urandom, 4'hF, 1'b1);
        apb_read(APB_ADDR_W'(addr), rdata, slverr);
        expect_equal($sformatf("read 0x%03h PSLVERR", addr), 32'(slverr), 1);
      end
      for (int addr = 'h96C; addr < 'h9C0; addr += 4) begin
        write_expect(APB_ADDR_W'(addr), $urandom, 4'hF, 1'b1);
      end
      write_expect(16'h901, 32'h1, 4'hF, 1'b1);
      read_expect(16'h900, mirror[16'h900], "SIFT_CTRL after writes to holes");

      // DMA_IDLE and DMA_STAT.IDLE need the DMA idle, the sifting unit empty
      // and, with RUN = 0, no record of the run at the sifting unit's input
      // or in the decoy counters
      for (int combination = 0; combination < 64; combination++) begin
        if (combination[3] != mirror[16'h008][0]) begin
          write_stored(find_reg(16'h008), 32'(combination[3]), 4'hF);
        end
        dma.idle = combination[0];
        sift.busy = combination[1];
        sift.run_seen = combination[2];
        slot.run_state = combination[4];
        decoy.run_inside = combination[5];
        read_expect(16'h00C, status_image(16'h00C), "STATUS with BUSY");
        read_expect(16'h740, status_image(16'h740), "DMA_STAT with BUSY");
        read_expect(16'h918, {30'd0, sift.busy || decoy_busy(), sift.active},
                    "SIFT_STAT with BUSY");
        expect_equal($sformatf(
                     "DMA_IDLE, idle %0d busy %0d run seen %0d RUN %0d run state %0d inside %0d",
                     combination[0],
                     combination[1],
                     combination[2],
                     combination[3],
                     combination[4],
                     combination[5]
                     ), 32'(status_image(16'h00C) >> 1) & 32'h1,
                     32'(combination[1:0] == 2'b01 && (combination[3] || dma.error
                         || !(combination[2] || combination[5]))));
      end
      write_stored(find_reg(16'h008), 32'h0, 4'hF);
      sift.run_seen = 1'b0;
      slot.run_state = 1'b0;
      decoy.run_inside = 1'b0;

      // The ring guard refuses a write while the sifting unit is busy, and
      // while a record of the run can still be at its input
      dma.idle = 1'b1;
      dma.error = 1'b0;
      sift.busy = 1'b1;
      idle(2);
      write_stored(find_reg(16'h700), 32'h1234_5600, 4'hF);
      expect_equal("RING_BASE kept while the sifting unit is busy", dma.ring_base[31:0],
                   32'h0000_0000);
      write_stored(find_reg(16'h71C), 32'h1, 4'hF);
      expect_equal("WB_EN kept while the sifting unit is busy", 32'(dma.wb_enable), 0);
      sift.busy = 1'b0;
      slot.run_state = 1'b0;
      decoy.run_inside = 1'b0;
      sift.run_seen = 1'b1;
      idle(1);
      write_stored(find_reg(16'h700), 32'h1234_5600, 4'hF);
      expect_equal("RING_BASE kept while the run drains", dma.ring_base[31:0], 32'h0000_0000);
      sift.run_seen = 1'b0;
      idle(1);
      write_stored(find_reg(16'h700), 32'h1234_5600, 4'hF);
      expect_equal("RING_BASE once the sifting unit is empty", dma.ring_base[31:0], 32'h1234_5600);
    endtask

    function logic selected(string name);
      return test_name == "all" || test_name == name;
    endfunction

    function new(virtual tb_abq_csr_if bench, virtual abq_apb_if apb, virtual abq_tdc_ctl_if tdc,
                 virtual abq_merge_ctl_if merge, virtual abq_servo_ctl_if servo,
                 virtual abq_slot_ctl_if slot, virtual abq_dma_ctl_if dma,
                 virtual abq_fsync_ctl_if fsync, virtual abq_stats_ctl_if stats,
                 virtual abq_gate_ctl_if gate, virtual abq_sift_ctl_if sift,
                 virtual abq_decoy_ctl_if decoy);
      this.bench = bench;
      this.apb   = apb;
      this.tdc   = tdc;
      this.merge = merge;
      this.servo = servo;
      this.slot  = slot;
      this.dma   = dma;
      this.fsync = fsync;
      this.stats = stats;
      this.gate  = gate;
      this.sift  = sift;
      this.decoy = decoy;
    endfunction

    task run();
      errors = 0;
      checks = 0;
      count_running = 1'b0;
      cause_source = '0;
      overflow_source = '0;
      dead_time_source = '0;
      commit_cause = '0;
      commit_overflow = '0;
      commit_dead_time = '0;
      fs_drop_source = 1'b0;
      commit_fs_drop = 1'b0;
      load_source = 1'b0;
      commit_load = 1'b0;
      refused_source = 1'b0;
      commit_refused = 1'b0;
      switch_refused_model = 1'b0;
      tdc.input_busy = '0;
      slot.run_state = 1'b0;
      decoy.run_inside = 1'b0;
      slot.decoy_enable = 1'b0;
      decoy_enable_written = 1'b0;
      decoy_enable_last = 1'b0;
      decoy_commit_model = 1'b0;
      decoy_commit_every = 1'b0;
      decoy_commit_at = -1;
      decoy_committed = 1'b0;
      decoy_counting_next = 1'b0;
      decoy.result_held = 1'b0;
      decoy.window_open = 1'b0;
      decoy.result_frames = '0;
      decoy.result_first = '0;
      decoy.overrun = '0;
      decoy.result_counts = '0;
      merge.pending = '0;
      tdc.count = '0;
      tdc.table_ack = 1'b0;
      tdc.table_error = 1'b0;
      tdc.table_rdata = '0;
      bench.preset = 1'b0;
      table_busy = 1'b0;
      table_acked = 1'b0;
      table_requests = 0;
      table_min_delay = 0;
      table_max_delay = TABLE_DELAY_MAX;
      stats.resid_ack = 1'b0;
      stats.resid_rdata = '0;
      resid_busy = 1'b0;
      resid_acked = 1'b0;
      resid_requests = 0;
      resid_max_delay = RESID_DELAY_MAX;
      for (int i = 0; i < NUM_DATA_INPUTS; i++) begin
        for (int b = 0; b < RESID_BINS; b++) resid_model[i][b] = $urandom;
      end
      drive_sources();
      clear_pulse_counts();
      if (!$value$plusargs("test=%s", test_name)) test_name = "all";
      if (!$value$plusargs("transfers=%d", transfers)) transfers = 600;
      build_register_table();
      for (int i = 0; i < NUM_INPUTS; i++) begin
        for (int b = 0; b < 2; b++) begin
          for (int a = 0; a < TABLE_DEPTH; a++) table_model[i][b][a] = 13'($urandom);
        end
      end
      bench.rst_n = 1'b0;
      bus_idle();
      randomize_status();
      fork
        run_time_base();
        run_counter_model();
        run_monitors();
        run_table_responder();
        run_resid_responder();
        run_decoy_enable_model();
        run_decoy_commit_model();
      join_none
      @(negedge bench.clk);

      if (selected("reset_values")) test_reset_values();
      if (selected("access")) test_access();
      if (selected("decode")) test_decode();
      if (selected("irq")) test_irq();
      if (selected("counters")) test_counters();
      if (selected("saturation")) test_saturation();
      if (selected("pulses")) test_pulses();
      if (selected("table")) test_table();
      if (selected("ring_guard")) test_ring_guard();
      if (selected("offset_arm")) test_offset_arm();
      if (selected("latched_halves")) test_latched_halves();
      if (selected("reset_mid")) test_reset_mid();
      if (selected("stats")) test_stats();
      if (selected("hist_drop")) test_hist_drop();
      if (selected("skew_guard")) test_skew_guard();
      if (selected("skew_timing")) test_skew_timing();
      if (selected("gate")) test_gate();
      if (selected("sift")) test_sift();
      if (selected("config_write")) test_config_write();
      if (selected("decoy_commit")) test_decoy_commit();
      if (selected("pilot")) test_pilot();
      if (selected("random")) test_random();

      idle(4);
      if (checks == 0) fail($sformatf("no check ran for test %s", test_name));
      $display("%0d checks, %0d errors", checks, errors);
      if (errors == 0) begin
        $display("TEST PASSED");
      end else begin
        $error("TEST FAILED");
      end
      $finish;
    endtask
  endclass

  // The decoy counters' side of the table window: every request is
  // answered a cycle later, as both copies of the table do. A request that
  // meets COUNTING would meet a lookup in the unit, so it is counted.
  logic [31:0] decoy_words[DECOY_TABLE_DEPTH/DECOY_ENTRIES_PER_WORD];

  initial begin
    foreach (decoy_words[n]) decoy_words[n] = '0;
  end

  always @(posedge bench.clk) begin
    if (!bench.rst_n) begin
      decoy.table_ack <= 1'b0;
    end else begin
      decoy.table_ack <= decoy.table_request;
      if (decoy.table_request && slot.decoy_enable) begin
        bench.decoy_meetings <= bench.decoy_meetings + 1;
      end
      if (decoy.table_request) begin
        if (decoy.table_write) decoy_words[decoy.table_addr] <= decoy.table_wdata;
        decoy.table_rdata <= decoy_words[decoy.table_addr];
      end
    end
  end

  initial begin
    csr_bench test_bench;
    test_bench = new(bench, apb, tdc, merge, servo, slot, dma, fsync, stats, gate, sift, decoy);
    test_bench.run();
  end

endmodule
