// Pilot acquisition. Eight frequency hypotheses at a time fold the events of
// the pilot that SELECT named at START into 2,048-bin phase histograms over a
// dwell of stream time, and
// each histogram is correlated with the template. Coarse passes step the
// hypotheses 1 ppm apart over the span, and the final pass runs eight at
// 1/8 ppm around the winner, all started from the pilot position the winner
// measured mid-dwell, so the phase found is the drift since then and sets
// the frequency far finer than the grid.
module abq_pilot_acq (
    input logic clk,
    input logic rst_n,

    abq_lane_if.monitor    lanes,
    abq_servo_ctl_if.acq   ctl,
    abq_acq_handoff_if.acq handoff,

    input logic [abq_pkg::PERIOD_W-1:0] slot_period
);
  import abq_pkg::*;
  import abq_acq_pkg::*;

  // One sixteenth of a ppm of the pilot period, 30 fraction bits:
  // step = (SLOT_PERIOD x round(2^44 / 16e6)) >> 28
  localparam int unsigned STEP_K_W = 21;
  localparam logic [STEP_K_W-1:0] STEP_K = 21'd1099512;
  localparam int unsigned STEP_SHIFT = 28;

  // Watermark, registered
  time_t watermark_q;

  always_ff @(posedge clk) begin
    watermark_q <= lanes.watermark;
  end

  // Sequence and settings
  acq_state_e state;
  logic op_started;
  logic start;
  logic fine;
  logic signed [OFFSET_W-1:0] base_ppm;
  logic signed [OFFSET_W-1:0] centre;
  logic [HYP_W:0] hyp_count;
  logic [BIN_W:0] clear_count;
  logic [SCAN_W-1:0] scan_count;
  logic mid_mark;
  time_t pass_mid;
  logic [PERIOD_W-1:0] period_q;
  logic [7:0] span_q;
  logic pilot_b;

  // Datapath status and results
  logic recip_ready;
  logic [BIN_RECIP_W-1:0] bin_recip;
  logic any_behind;
  logic hist_idle;
  logic scan_done;
  logic test_ok;
  logic op_finished;
  logic [FIXED_W-1:0] anchor;
  logic [FIXED_W-1:0] result_epoch;
  logic [PERIOD_W-1:0] result_period;
  logic signed [31:0] freq_ppb;

  // Pilot period and step per sixteenth of a ppm
  logic [SPAN_W-1:0] pilot_period;
  // The step keeps 30 fraction bits, the bits below are dropped. SETUP
  // reads it over 2,000 cycles after the start, so the product is spread
  // over as many stages as its adds need.
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [PERIOD_W+STEP_K_W+1:0] step_product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [STEP_W-1:0] step;

  assign pilot_period = {period_q, 8'd0};

  abq_servo_mul #(
      .A_W   (PERIOD_W + 1),
      .B_W   (STEP_K_W),
      .SPREAD(1'b1)
  ) u_step_mul (
      .clk    (clk),
      .a      ({1'b0, period_q}),
      .b      (STEP_K),
      .product(step_product)
  );

  always_ff @(posedge clk) begin
    step <= step_product[STEP_SHIFT+:STEP_W];
  end

  // Template, registered here so the correlators see a near copy
  logic signed [TEMPLATE_TAPS-1:0][TAP_W-1:0] template_q;

  always_ff @(posedge clk) begin
    template_q <= ctl.acq_template;
  end

  // Hypothesis table for the pass
  logic signed [OFFSET_W-1:0] hyp_offset[HYPOTHESES];
  logic [SPAN_W-1:0] hyp_period[HYPOTHESES];
  logic [HYPOTHESES-1:0] hyp_used;
  logic signed [OFFSET_W-1:0] setup_offset;
  logic signed [SKEW_PRODUCT_W-1:0] skew_product;
  logic signed [SKEW_PRODUCT_W-1:0] skew_rounded;
  logic [HYP_W-1:0] setup_index;
  logic signed [OFFSET_W-1:0] setup_signed;

  assign setup_index = hyp_count[HYP_W-1:0];
  assign setup_signed = $signed({{(OFFSET_W - HYP_W) {1'b0}}, setup_index});
  assign setup_offset = fine ? centre + (setup_signed <<< 1) - FINE_LOW
                             : (base_ppm + setup_signed) <<< PPM_SHIFT;
  assign skew_product = setup_offset * $signed({1'b0, step});
  assign skew_rounded = skew_product + SKEW_PRODUCT_W'(1 << 7);

  always_ff @(posedge clk) begin
    if (state == ACQ_SETUP && !hyp_count[HYP_W]) begin
      hyp_offset[setup_index] <= setup_offset;
      hyp_period[setup_index] <= pilot_period + SPAN_W'(skew_rounded >>> 8);
      hyp_used[setup_index]   <= fine || base_ppm + setup_signed <= $signed({3'b000, span_q});
    end
  end

  // Events of the chosen pilot, lane 0 first
  logic pilot_valid;
  time_t pilot_time;
  logic [LANES-1:0] lane_pilot;
  logic [INPUT_W-1:0] pilot_input;

  assign pilot_input = pilot_b ? INPUT_W'(PILOT_B_INPUT) : INPUT_W'(PILOT_INPUT);

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      lane_pilot[l] = lanes.valid[l] && lanes.lane[l].input_id == pilot_input;
    end
    pilot_valid = state == ACQ_DWELL && |lane_pilot;
    pilot_time  = lane_pilot[0] ? lanes.lane[0].time_stamp : lanes.lane[1].time_stamp;
  end

  // Hypothesis NCOs; the final pass starts every one from the anchor
  logic [FIXED_W-1:0] nco_anchor[HYPOTHESES];
  logic [FIXED_W-1:0] load_epoch;
  logic [HYPOTHESES-1:0] nco_behind;
  // Every hypothesis sees the same events and scan, so lane 0 paces them all
  /* verilator lint_off UNUSEDSIGNAL */
  logic [HYPOTHESES-1:0] nco_bin_valid;
  logic [HYPOTHESES-1:0] scan_finished;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [HYPOTHESES-1:0][BIN_W-1:0] nco_bin;
  logic nco_load;

  assign nco_load   = state == ACQ_LOAD;
  assign load_epoch = fine ? anchor : {watermark_q, EPOCH_FRAC_W'(0)};
  assign any_behind = |nco_behind;

  for (genvar h = 0; h < HYPOTHESES; h++) begin : g_nco
    abq_acq_nco #(
        .SPAN_W (SPAN_W),
        .RECIP_W(BIN_RECIP_W),
        .BIN_W  (BIN_W)
    ) u_nco (
        .clk        (clk),
        .rst_n      (rst_n),
        .load       (nco_load),
        .load_epoch (load_epoch),
        .period     (hyp_period[h]),
        .recip      (bin_recip),
        .mark       (mid_mark),
        .watermark  (lanes.watermark),
        .event_valid(pilot_valid),
        .event_time (pilot_time),
        .anchor     (nco_anchor[h]),
        .behind     (nco_behind[h]),
        .bin_valid  (nco_bin_valid[h]),
        .bin        (nco_bin[h])
    );
  end

  // Histogram banks
  logic [HYPOTHESES-1:0][COUNT_W-1:0] counts;
  logic [BIN_W-1:0] scan_addr;
  logic scan_active;
  logic scan_main;
  logic read_valid;
  logic read_main;

  assign scan_active = state == ACQ_SCAN && scan_count < SCAN_W'(SCAN_STEPS);
  assign scan_main = scan_count >= SCAN_W'(PREROLL);
  assign scan_addr = scan_main ? BIN_W'(scan_count - SCAN_W'(PREROLL))
                               : BIN_W'(scan_count) - BIN_W'(PREROLL);

  abq_acq_hist #(
      .HYPOTHESES(HYPOTHESES),
      .BINS      (BINS),
      .COUNT_W   (COUNT_W),
      .QUEUE     (QUEUE)
  ) u_hist (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (state == ACQ_CLEAR),
      .update_enable(state == ACQ_DWELL || state == ACQ_DRAIN),
      .bin_valid    (nco_bin_valid[0]),
      .bin_set      (nco_bin),
      .sweep        (state == ACQ_CLEAR && !clear_count[BIN_W]),
      .sweep_addr   (clear_count[BIN_W-1:0]),
      .scan         (scan_active),
      .scan_clear   (scan_main),
      .scan_addr    (scan_addr),
      .idle         (hist_idle),
      .counts       (counts)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
      read_main  <= 1'b0;
    end else begin
      read_valid <= scan_active;
      read_main  <= scan_active && scan_main;
    end
  end

  // Correlation and peak search per hypothesis
  logic scan_clear;
  logic signed [SCORE_W-1:0] hyp_peak[HYPOTHESES];
  logic signed [SCORE_W-1:0] hyp_left[HYPOTHESES];
  logic signed [SCORE_W-1:0] hyp_right[HYPOTHESES];
  logic signed [SCORE_W-1:0] hyp_second[HYPOTHESES];
  logic [BIN_W-1:0] hyp_bin[HYPOTHESES];

  assign scan_clear = state == ACQ_DRAIN;
  assign scan_done  = scan_finished[0];

  for (genvar h = 0; h < HYPOTHESES; h++) begin : g_scan
    abq_acq_scan #(
        .COUNT_W(COUNT_W),
        .BIN_W  (BIN_W),
        .TAPS   (TEMPLATE_TAPS),
        .TAP_W  (TAP_W),
        .SCORE_W(SCORE_W)
    ) u_scan (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (scan_clear),
        .taps     (template_q),
        .bin_valid(read_valid),
        .bin_main (read_main),
        .bin_count(counts[h]),
        .done     (scan_finished[h]),
        .peak     (hyp_peak[h]),
        .left     (hyp_left[h]),
        .right    (hyp_right[h]),
        .second   (hyp_second[h]),
        .peak_bin (hyp_bin[h])
    );
  end

  // Winner of the coarse passes, then of the final pass. Each winner keeps
  // the epoch its NCO had at the middle of the dwell, where the histogram's
  // phase holds whatever the frequency error.
  logic [HYP_W-1:0] select_index;
  logic signed [SCORE_W-1:0] best_peak;
  logic signed [SCORE_W-1:0] best_left;
  logic signed [SCORE_W-1:0] best_right;
  logic [BIN_W-1:0] best_bin;
  logic signed [OFFSET_W-1:0] best_offset;
  logic [FIXED_W-1:0] best_epoch;
  time_t best_mid;

  assign select_index = hyp_count[HYP_W-1:0];

  abq_acq_select #(
      .SCORE_W (SCORE_W),
      .BIN_W   (BIN_W),
      .OFFSET_W(OFFSET_W),
      .FIXED_W (FIXED_W)
  ) u_select (
      .clk         (clk),
      .rst_n       (rst_n),
      .restart     (start || (state == ACQ_LOAD && fine)),
      .offer       (state == ACQ_SELECT && hyp_used[select_index] && !hyp_count[HYP_W]),
      .offer_peak  (hyp_peak[select_index]),
      .offer_left  (hyp_left[select_index]),
      .offer_right (hyp_right[select_index]),
      .offer_second(hyp_second[select_index]),
      .offer_bin   (hyp_bin[select_index]),
      .offer_offset(hyp_offset[select_index]),
      .offer_epoch (nco_anchor[select_index]),
      .offer_mid   (pass_mid),
      .ratio       (ctl.acq_ratio),
      .min_peak    (ctl.acq_min_peak),
      .best_peak   (best_peak),
      .best_left   (best_left),
      .best_right  (best_right),
      .best_bin    (best_bin),
      .best_offset (best_offset),
      .best_epoch  (best_epoch),
      .best_mid    (best_mid),
      .test_ok     (test_ok)
  );

  // Sequencing, status and hand-off
  abq_acq_control u_control (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctl          (ctl),
      .handoff      (handoff),
      .slot_period  (slot_period),
      .watermark    (lanes.watermark),
      .watermark_q  (watermark_q),
      .recip_ready  (recip_ready),
      .any_behind   (any_behind),
      .hist_idle    (hist_idle),
      .scan_done    (scan_done),
      .test_ok      (test_ok),
      .op_finished  (op_finished),
      .best_offset  (best_offset),
      .result_epoch (result_epoch),
      .result_period(result_period),
      .freq_ppb     (freq_ppb),
      .state        (state),
      .op_started   (op_started),
      .start        (start),
      .fine         (fine),
      .base_ppm     (base_ppm),
      .centre       (centre),
      .hyp_count    (hyp_count),
      .clear_count  (clear_count),
      .scan_count   (scan_count),
      .mid_mark     (mid_mark),
      .pass_mid     (pass_mid),
      .period_q     (period_q),
      .span_q       (span_q),
      .pilot_b      (pilot_b)
  );

  // Interpolation, drift, frequency and result epoch
  abq_acq_solve u_solve (
      .clk          (clk),
      .rst_n        (rst_n),
      .state        (state),
      .op_started   (op_started),
      .start        (start),
      .fine         (fine),
      .clear_first  (clear_count == '0),
      .period_q     (period_q),
      .pilot_period (pilot_period),
      .step         (step),
      .pass_mid     (pass_mid),
      .best_peak    (best_peak),
      .best_left    (best_left),
      .best_right   (best_right),
      .best_bin     (best_bin),
      .best_offset  (best_offset),
      .best_epoch   (best_epoch),
      .best_mid     (best_mid),
      .recip_ready  (recip_ready),
      .bin_recip    (bin_recip),
      .op_finished  (op_finished),
      .anchor       (anchor),
      .result_epoch (result_epoch),
      .result_period(result_period),
      .freq_ppb     (freq_ppb)
  );

endmodule
