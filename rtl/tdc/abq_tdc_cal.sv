// Calibration tables, timestamp lookup and calibration runs for all nine inputs.
// Every input owns two table banks, and its events read only the active one,
// so writes from the register window and from the table build always go to
// the shadow bank and an event never sees half a table. After reset both
// banks are filled with the linear table before any hit is taken. Each input
// also has a code histogram that a run fills from front-end hits, or a
// background pass from out-of-gate samples, before it builds a new table.
module abq_tdc_cal (
    input logic clk,
    input logic rst_n,
    abq_raw_event_if.cal raw[abq_pkg::NUM_INPUTS],
    input abq_pkg::coarse_t count,
    abq_tdc_ctl_if.cal ctl,
    abq_bg_sample_if.cal bg,
    abq_timed_event_if.cal timed
);
  import abq_pkg::*;

  // Cycles from the port cycle of a hit to its raw.valid, and from there to
  // timed.valid. The front end takes a hit, sampling its enable, two cycles
  // after the port cycle, and the dead-time history follows that enable.
  localparam int unsigned FE_LATENCY = 4;
  localparam int unsigned FE_TAKE_STAGE = 2;
  localparam int unsigned LOOKUP_LATENCY = 5;
  localparam int unsigned CAPTURE_DELAY = FE_LATENCY + LOOKUP_LATENCY;
  localparam int unsigned ENABLE_DELAY = FE_LATENCY - FE_TAKE_STAGE + LOOKUP_LATENCY - 1;
  localparam int unsigned HITS_LOG2_W = 5;

  logic [NUM_INPUTS-1:0] event_valid;
  raw_event_t [NUM_INPUTS-1:0] event_hit;

  logic fill_write;
  logic [TABLE_ADDR_W-1:0] fill_addr;
  logic [TABLE_W-1:0] fill_data;
  logic tables_ready;
  logic [NUM_INPUTS-1:0] active_bank;

  logic [NUM_INPUTS-1:0] window_bank0_write;
  logic [NUM_INPUTS-1:0] window_bank1_write;
  logic [NUM_INPUTS-1:0] window_bank0_read;
  logic [NUM_INPUTS-1:0] window_bank1_read;
  logic [TABLE_ADDR_W-1:0] window_addr;
  logic [TABLE_W-1:0] window_wdata;

  logic swap_now;
  logic [NUM_INPUTS-1:0] unit_start;
  logic [NUM_INPUTS-1:0] unit_stop;
  logic [HITS_LOG2_W-1:0] unit_hits_log2;
  logic from_background;
  logic [NUM_INPUTS-1:0] building;
  logic [NUM_INPUTS-1:0] built;
  logic [NUM_INPUTS-1:0][CODE_W-1:0] span;
  logic [NUM_INPUTS-1:0] background_valid;
  logic [NUM_INPUTS-1:0][CODE_W-1:0] background_code;
  logic [NUM_INPUTS-1:0] sample_valid;
  logic [NUM_INPUTS-1:0][CODE_W-1:0] sample_code;
  logic [NUM_INPUTS-1:0] build_write;
  logic [NUM_INPUTS-1:0][TABLE_ADDR_W-1:0] build_addr;
  logic [NUM_INPUTS-1:0][TABLE_W-1:0] build_data;

  logic [NUM_INPUTS-1:0] entry_bank;
  logic [NUM_INPUTS-1:0][TABLE_W-1:0] entry;
  logic [NUM_INPUTS-1:0][TABLE_ADDR_W-1:0] lookup_addr;

  // Bank ports, read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_INPUTS-1:0] bank0_write;
  logic [NUM_INPUTS-1:0] bank1_write;
  logic [NUM_INPUTS-1:0] bank0_read;
  logic [NUM_INPUTS-1:0] bank1_read;
  logic [NUM_INPUTS-1:0] lookup_bank0_read;
  logic [NUM_INPUTS-1:0] lookup_bank1_read;
  logic [NUM_INPUTS-1:0][TABLE_ADDR_W-1:0] table_waddr;
  logic [NUM_INPUTS-1:0][TABLE_ADDR_W-1:0] table_raddr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_INPUTS-1:0][TABLE_W-1:0] bank0_rdata;
  logic [NUM_INPUTS-1:0][TABLE_W-1:0] bank1_rdata;

  logic window_request;
  logic window_ack;
  logic window_error;

  logic [NUM_INPUTS-1:0] enable_delay[ENABLE_DELAY];
  coarse_t capture_delay[CAPTURE_DELAY];
  coarse_t capture_coarse;
  logic [NUM_INPUTS-1:0] timed_valid;
  timed_event_t [NUM_INPUTS-1:0] timed_event;
  logic [NUM_INPUTS-1:0] dead_time_drop;
  logic [NUM_INPUTS-1:0] lookup_busy;
  logic [NUM_INPUTS-1:0] front_busy;
  logic [NUM_INPUTS-1:0] input_busy;

  // Raw events
  for (genvar i = 0; i < NUM_INPUTS; i++) begin : g_raw
    assign event_valid[i] = raw[i].valid;
    assign event_hit[i] = raw[i].hit;
    assign raw[i].tables_ready = tables_ready;
    assign front_busy[i] = raw[i].busy;
  end

  // Fill after reset
  abq_tdc_table_init u_init (
      .clk         (clk),
      .rst_n       (rst_n),
      .fill_write  (fill_write),
      .fill_addr   (fill_addr),
      .fill_data   (fill_data),
      .tables_ready(tables_ready)
  );

  // Register window
  assign window_request = ctl.table_request;

  abq_tdc_table_window u_window (
      .clk          (clk),
      .rst_n        (rst_n),
      .tables_ready (tables_ready),
      .active_bank  (active_bank),
      .event_valid  (event_valid),
      .building     (building),
      .request      (window_request),
      .request_write(ctl.table_write),
      .request_input(ctl.table_input),
      .request_bank (ctl.table_bank),
      .request_addr (ctl.table_addr),
      .request_wdata(ctl.table_wdata),
      .ack          (window_ack),
      .error        (window_error),
      .rdata        (ctl.table_rdata),
      .bank0_write  (window_bank0_write),
      .bank1_write  (window_bank1_write),
      .bank0_read   (window_bank0_read),
      .bank1_read   (window_bank1_read),
      .window_addr  (window_addr),
      .window_wdata (window_wdata),
      .bank0_rdata  (bank0_rdata),
      .bank1_rdata  (bank1_rdata)
  );

  // Table banks
  for (genvar i = 0; i < NUM_INPUTS; i++) begin : g_table
    abq_tdc_table u_table (
        .clk               (clk),
        .rst_n             (rst_n),
        .swap              (swap_now),
        .active_bank       (active_bank[i]),
        .fill_write        (fill_write),
        .fill_addr         (fill_addr),
        .fill_data         (fill_data),
        .build_write       (build_write[i]),
        .build_addr        (build_addr[i]),
        .build_data        (build_data[i]),
        .window_bank0_write(window_bank0_write[i]),
        .window_bank1_write(window_bank1_write[i]),
        .window_bank0_read (window_bank0_read[i]),
        .window_bank1_read (window_bank1_read[i]),
        .window_addr       (window_addr),
        .window_wdata      (window_wdata),
        .event_valid       (event_valid[i]),
        .event_addr        (lookup_addr[i]),
        .entry_bank        (entry_bank[i]),
        .entry             (entry[i]),
        .bank0_write       (bank0_write[i]),
        .bank1_write       (bank1_write[i]),
        .bank0_read        (bank0_read[i]),
        .bank1_read        (bank1_read[i]),
        .lookup_bank0_read (lookup_bank0_read[i]),
        .lookup_bank1_read (lookup_bank1_read[i]),
        .write_addr        (table_waddr[i]),
        .read_addr         (table_raddr[i]),
        .bank0_rdata       (bank0_rdata[i]),
        .bank1_rdata       (bank1_rdata[i])
    );
  end

  // Enable as it was when the hit now at the dead-time stage was taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < ENABLE_DELAY; stage++) begin
        enable_delay[stage] <= '0;
      end
    end else begin
      enable_delay[0] <= ctl.ch_en;
      for (int stage = 1; stage < ENABLE_DELAY; stage++) begin
        enable_delay[stage] <= enable_delay[stage-1];
      end
    end
  end

  // Lookups
  for (genvar i = 0; i < NUM_INPUTS; i++) begin : g_lookup
    abq_tdc_lookup u_lookup (
        .clk           (clk),
        .rst_n         (rst_n),
        .event_valid   (event_valid[i]),
        .event_hit     (event_hit[i]),
        .read_addr     (lookup_addr[i]),
        .entry_bank    (entry_bank[i]),
        .entry         (entry[i]),
        .skew          (ctl.skew[i]),
        .dead_time     (ctl.dead_time),
        .enable_at_take(enable_delay[ENABLE_DELAY-1][i]),
        .timed_valid   (timed_valid[i]),
        .timed_event   (timed_event[i]),
        .dead_time_drop(dead_time_drop[i]),
        .busy          (lookup_busy[i])
    );
  end

  // Capture count of the hits now at the output. The delay resets to zero,
  // which is what the count read during reset.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < CAPTURE_DELAY; stage++) begin
        capture_delay[stage] <= '0;
      end
    end else begin
      capture_delay[0] <= count;
      for (int stage = 1; stage < CAPTURE_DELAY; stage++) begin
        capture_delay[stage] <= capture_delay[stage-1];
      end
    end
  end

  assign timed.valid = timed_valid;
  assign timed.timed = timed_event;
  assign capture_coarse = capture_delay[CAPTURE_DELAY-1];
  assign timed.capture_coarse = capture_coarse;
  assign ctl.dead_time_drop = dead_time_drop;
  assign ctl.input_busy = input_busy;
  assign ctl.tables_ready = tables_ready;
  assign ctl.active_bank = active_bank;
  assign ctl.table_ack = window_ack;
  assign ctl.table_error = window_error;

  // Events in flight, for the skew guard. The bits are registered here and
  // not in the register file, so that no path runs from a front end through
  // this unit to the register file. The register file delays the merge's
  // pending bits by the same cycle before it combines the two.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      input_busy <= '0;
    end else begin
      input_busy <= front_busy | event_valid | lookup_busy;
    end
  end

  // Run and swap sequencing
  abq_tdc_build_ctl #(
      .HITS_LOG2_W(HITS_LOG2_W)
  ) u_build_ctl (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (ctl.cal_start),
      .swap             (ctl.cal_swap),
      .auto_swap        (ctl.cal_auto_swap),
      .background_enable(ctl.cal_bg_enable),
      .mask             (ctl.cal_mask),
      .hits_log2        (ctl.cal_hits_log2),
      .busy             (ctl.cal_busy),
      .done             (ctl.cal_done),
      .done_pulse       (ctl.cal_done_pulse),
      .swap_now         (swap_now),
      .unit_start       (unit_start),
      .unit_stop        (unit_stop),
      .unit_hits_log2   (unit_hits_log2),
      .from_background  (from_background),
      .unit_building    (building),
      .unit_built       (built)
  );

  // Background samples, lane 0 first when both lanes carry one input. The
  // choice depends on the lane alone, never on the code.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      background_valid <= '0;
    end else begin
      for (int i = 0; i < NUM_INPUTS; i++) begin
        background_valid[i] <= (bg.valid[0] && (bg.input_id[0] == INPUT_W'(i)))
            || (bg.valid[1] && (bg.input_id[1] == INPUT_W'(i)));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_INPUTS; i++) begin
      background_code[i] <= (bg.valid[0] && (bg.input_id[0] == INPUT_W'(i))) ?
          bg.code[0] : bg.code[1];
    end
  end

  // Histograms
  for (genvar i = 0; i < NUM_INPUTS; i++) begin : g_hist
    assign sample_valid[i] = from_background ? background_valid[i] : event_valid[i];
    assign sample_code[i]  = from_background ? background_code[i] : event_hit[i].code;

    abq_tdc_hist #(
        .HITS_LOG2_W(HITS_LOG2_W)
    ) u_hist (
        .clk         (clk),
        .rst_n       (rst_n),
        .start       (unit_start[i]),
        .stop        (unit_stop[i]),
        .hits_log2   (unit_hits_log2),
        .building    (building[i]),
        .built       (built[i]),
        .span        (span[i]),
        .sample_valid(sample_valid[i]),
        .sample_code (sample_code[i]),
        .build_write (build_write[i]),
        .build_addr  (build_addr[i]),
        .build_data  (build_data[i])
    );
  end

  assign ctl.span_taps = span;

endmodule
