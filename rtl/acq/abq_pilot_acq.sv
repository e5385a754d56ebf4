// Pilot acquisition. Eight frequency hypotheses at a time fold the pilot
// events into 2,048-bin phase histograms over a dwell of stream time, and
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

  // Sizes
  localparam int unsigned HYPOTHESES = 8;
  localparam int unsigned HYP_W = $clog2(HYPOTHESES);
  localparam int unsigned BINS = 2048;
  localparam int unsigned BIN_W = $clog2(BINS);
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned TEMPLATE_TAPS = 16;
  localparam int unsigned TAP_W = 8;
  localparam int unsigned SCORE_W = 28;
  localparam int unsigned PREROLL = TEMPLATE_TAPS - 1;
  localparam int unsigned SCAN_STEPS = BINS + PREROLL;
  localparam int unsigned SCAN_W = $clog2(SCAN_STEPS + 1);
  localparam int unsigned FIXED_W = TIME_W + EPOCH_FRAC_W;
  localparam int unsigned SPAN_W = PERIOD_W + 8;
  localparam int unsigned QUEUE = 4;

  // Divider and multiplier shared by every step that needs one
  localparam int unsigned DIV_NUM_W = 64;
  localparam int unsigned DIV_DEN_W = 46;
  localparam int unsigned MUL_A_W = SPAN_W;
  localparam int unsigned MUL_B_W = 32;
  localparam int unsigned MUL_P_W = MUL_A_W + MUL_B_W;

  // Bin reciprocal: bin = (phase x floor(2^57 / SLOT_PERIOD)) >> 32
  localparam int unsigned RECIP_SHIFT = 57;
  localparam int unsigned BIN_RECIP_W = 27;

  // One sixteenth of a ppm of the pilot period, 30 fraction bits:
  // step = (SLOT_PERIOD x round(2^44 / 16e6)) >> 28
  localparam int unsigned STEP_K_W = 21;
  localparam logic [STEP_K_W-1:0] STEP_K = 21'd1099512;
  localparam int unsigned STEP_SHIFT = 28;
  localparam int unsigned STEP_W = 25;
  localparam int unsigned OFFSET_W = 11;
  localparam int unsigned SKEW_PRODUCT_W = OFFSET_W + STEP_W + 1;

  // Hypothesis offsets in sixteenths of a ppm
  localparam int unsigned SPAN_MAX = 27;
  localparam int unsigned PPM_SHIFT = 4;
  localparam logic [2:0] FINE_PASS = 3'd7;
  localparam logic signed [OFFSET_W-1:0] STRIDE = OFFSET_W'(HYPOTHESES);
  localparam logic signed [OFFSET_W-1:0] FINE_LOW = OFFSET_W'(7);

  // Interpolated position in 1/256 bin
  localparam int unsigned SUB_W = 8;
  localparam int unsigned POS_W = BIN_W + SUB_W;
  localparam int unsigned CENTRE_TAP = 8;
  localparam int unsigned DELTA_MAX = 1 << (SUB_W - 1);

  // Frequency from the drift: SLOT_PERIOD x (phase >> 8) / (cycles << 26)
  localparam int unsigned DRIFT_DROP = 8;
  localparam int unsigned DRIFT_SCALE = 26;
  localparam int unsigned DRIFT_CYCLES_W = DIV_DEN_W - DRIFT_SCALE;
  localparam logic [MUL_A_W-1:0] PPB_SCALE = MUL_A_W'(1_000_000_000);

  localparam int unsigned DWELL_W = 8 + 9;
  localparam int unsigned DRAIN_CYCLES = 8;

  typedef enum logic [4:0] {
    ACQ_IDLE,
    ACQ_CLEAR,
    ACQ_SETUP,
    ACQ_LOAD,
    ACQ_CATCHUP,
    ACQ_DWELL,
    ACQ_DRAIN,
    ACQ_SCAN,
    ACQ_SELECT,
    ACQ_TEST,
    ACQ_INTERP,
    ACQ_PLACE,
    ACQ_SCALE,
    ACQ_RATE,
    ACQ_PPB_SCALE,
    ACQ_PPB_RATE,
    ACQ_HANDOFF
  } acq_state_e;

  acq_state_e state;
  acq_state_e state_q;
  logic op_started;

  // Watermark, registered
  time_t watermark_q;

  always_ff @(posedge clk) begin
    watermark_q <= lanes.watermark;
  end

  // Commands and settings
  logic start;
  logic abort;
  logic [PERIOD_W-1:0] period_q;
  logic [7:0] span_q;
  logic [7:0] dwell_q;

  assign abort = ctl.acq_abort && state != ACQ_IDLE;
  assign start = ctl.acq_start && state == ACQ_IDLE;

  always_ff @(posedge clk) begin
    if (start) begin
      period_q <= slot_period;
      span_q   <= ctl.span_ppm > 8'(SPAN_MAX) ? 8'(SPAN_MAX) : ctl.span_ppm;
      dwell_q  <= ctl.dwell_us;
    end
  end

  // Pilot period and step per sixteenth of a ppm
  logic [SPAN_W-1:0] pilot_period;
  // The step keeps 30 fraction bits, the bits below are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PERIOD_W+STEP_K_W-1:0] step_product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [STEP_W-1:0] step;

  assign pilot_period = {period_q, 8'd0};

  always_ff @(posedge clk) begin
    step_product <= period_q * STEP_K;
    step <= step_product[STEP_SHIFT+:STEP_W];
  end

  // Shared divider and multiplier
  logic div_start;
  logic [DIV_NUM_W-1:0] div_numerator;
  logic [DIV_DEN_W-1:0] div_denominator;
  logic div_busy;
  logic div_done;
  logic [DIV_NUM_W-1:0] div_quotient;
  logic mul_start;
  logic [MUL_A_W-1:0] mul_multiplicand;
  logic [MUL_B_W-1:0] mul_multiplier;
  logic mul_busy;
  logic mul_done;
  // No product here needs more than 64 bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MUL_P_W-1:0] mul_product;
  /* verilator lint_on UNUSEDSIGNAL */

  abq_acq_div #(
      .NUM_W(DIV_NUM_W),
      .DEN_W(DIV_DEN_W)
  ) u_div (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (div_start),
      .numerator  (div_numerator),
      .denominator(div_denominator),
      .busy       (div_busy),
      .done       (div_done),
      .quotient   (div_quotient)
  );

  abq_acq_mul #(
      .A_W(MUL_A_W),
      .B_W(MUL_B_W)
  ) u_mul (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (mul_start),
      .multiplicand(mul_multiplicand),
      .multiplier  (mul_multiplier),
      .busy        (mul_busy),
      .done        (mul_done),
      .product     (mul_product)
  );

  logic [BIN_RECIP_W-1:0] bin_recip;
  logic recip_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      recip_ready <= 1'b0;
    end else if (state == ACQ_CLEAR && div_done) begin
      recip_ready <= 1'b1;
    end
    if (state == ACQ_CLEAR && div_done) begin
      if (div_quotient[DIV_NUM_W-1:BIN_RECIP_W] != '0) begin
        bin_recip <= '1;
      end else begin
        bin_recip <= div_quotient[BIN_RECIP_W-1:0];
      end
    end
  end

  // Pass sequencing
  logic [2:0] pass;
  logic fine;
  logic signed [OFFSET_W-1:0] base_ppm;
  logic signed [OFFSET_W-1:0] centre;
  logic [HYP_W:0] hyp_count;
  logic [BIN_W:0] clear_count;
  logic [SCAN_W-1:0] scan_count;
  logic [3:0] drain_count;
  time_t dwell_end;
  time_t dwell_mid;
  time_t pass_mid;
  logic mid_seen;
  logic mid_mark;
  logic [DWELL_W-1:0] dwell_cycles;
  logic more_coarse;
  logic scan_done;
  logic any_behind;

  assign dwell_cycles = {dwell_q, 8'd0} + {1'b0, dwell_q, 7'd0};
  assign more_coarse = base_ppm + STRIDE <= $signed({3'b000, span_q});
  assign mid_mark = state == ACQ_DWELL && !mid_seen && !time_before(lanes.watermark, dwell_mid);

  always_ff @(posedge clk) begin
    if (!rst_n || state != ACQ_DWELL) begin
      mid_seen <= 1'b0;
    end else if (mid_mark) begin
      mid_seen <= 1'b1;
    end
    if (mid_mark) begin
      pass_mid <= lanes.watermark;
    end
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

  // Pilot events, lane 0 first
  logic pilot_valid;
  time_t pilot_time;
  logic [LANES-1:0] lane_pilot;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      lane_pilot[l] = lanes.valid[l] && lanes.lane[l].input_id == INPUT_W'(PILOT_INPUT);
    end
    pilot_valid = state == ACQ_DWELL && |lane_pilot;
    pilot_time  = lane_pilot[0] ? lanes.lane[0].time_stamp : lanes.lane[1].time_stamp;
  end

  // Hypothesis NCOs; the final pass starts every one from the anchor
  logic [FIXED_W-1:0] nco_anchor[HYPOTHESES];
  logic [FIXED_W-1:0] load_epoch;
  logic [FIXED_W-1:0] anchor;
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
  logic hist_idle;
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
        .taps     (ctl.acq_template),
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
  time_t coarse_mid;
  logic test_ok;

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

  // Parabolic interpolation: delta = (r - l) / (2 (2c - l - r)) bins
  logic signed [SCORE_W+1:0] curve;
  logic signed [SCORE_W:0] slope;
  logic [SCORE_W:0] slope_size;
  logic signed [SUB_W:0] delta;
  logic [POS_W-1:0] position;
  logic [POS_W-1:0] position_size;
  logic position_negative;

  assign curve = (SCORE_W + 2)'(best_peak) * 4 - ((SCORE_W + 2)'(best_left) <<< 1)
      - ((SCORE_W + 2)'(best_right) <<< 1);
  assign slope = (SCORE_W + 1)'(best_right) - (SCORE_W + 1)'(best_left);
  assign slope_size = slope < 0 ? -slope : slope;

  always_ff @(posedge clk) begin
    logic [SUB_W:0] size;
    if (state == ACQ_SELECT) begin
      delta <= '0;
    end else if (state == ACQ_INTERP && div_done) begin
      size = div_quotient > DIV_NUM_W'(DELTA_MAX) ? (SUB_W + 1)'(DELTA_MAX)
                                                   : (SUB_W + 1)'(div_quotient);
      delta <= slope < 0 ? -$signed(size) : $signed(size);
    end
  end

  // Bin under the centre tap, at the middle of the bin, plus the fraction.
  // In the final pass the position is a signed drift from the anchor.
  assign position = {best_bin - BIN_W'(PREROLL - CENTRE_TAP), SUB_W'(DELTA_MAX)} + POS_W'(delta);
  assign position_negative = fine && position[POS_W-1];
  assign position_size = position_negative ? -position : position;

  // Phase of the position, then the drift rate and its rate in ppb
  logic [SPAN_W-1:0] phase;
  logic [PERIOD_W-1:0] drift;
  logic [PERIOD_W-1:0] result_period;
  logic [PERIOD_W-1:0] period_change;
  logic period_change_negative;
  logic [DRIFT_CYCLES_W-1:0] drift_cycles;
  // The gap between the two middles is far below 2^20 cycles
  /* verilator lint_off UNUSEDSIGNAL */
  time_t mid_gap;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [SKEW_PRODUCT_W-1:0] result_skew;
  logic [PERIOD_W-1:0] coarse_period;
  logic [PERIOD_W-1:0] frequency_size;

  assign mid_gap = pass_mid - coarse_mid;
  assign drift_cycles = mid_gap[FINE_W+:DRIFT_CYCLES_W];
  assign result_skew = best_offset * $signed({1'b0, step}) + SKEW_PRODUCT_W'(1 << 15);
  assign coarse_period = period_q + PERIOD_W'(result_skew >>> 16);

  always_comb begin
    mul_start = 1'b0;
    mul_multiplicand = pilot_period;
    mul_multiplier = MUL_B_W'(position_size);
    div_start = 1'b0;
    div_numerator = DIV_NUM_W'(1) << RECIP_SHIFT;
    div_denominator = DIV_DEN_W'(period_q);
    case (state)
      ACQ_CLEAR: begin
        div_start = clear_count == '0;
      end
      ACQ_INTERP: begin
        div_start = !op_started && curve > 0;
        div_numerator = DIV_NUM_W'(slope_size) << SUB_W;
        div_denominator = DIV_DEN_W'(curve);
      end
      ACQ_PLACE: begin
        mul_start = !op_started;
      end
      ACQ_SCALE: begin
        mul_start = !op_started;
        mul_multiplicand = MUL_A_W'(period_q);
        mul_multiplier = MUL_B_W'(phase >> DRIFT_DROP);
      end
      ACQ_RATE: begin
        div_start = !op_started;
        div_numerator = DIV_NUM_W'(mul_product);
        div_denominator = {drift_cycles, DRIFT_SCALE'(0)};
      end
      ACQ_PPB_SCALE: begin
        mul_start = !op_started;
        mul_multiplicand = PPB_SCALE;
        mul_multiplier = period_change;
      end
      ACQ_PPB_RATE: begin
        div_start = !op_started;
        div_numerator = DIV_NUM_W'(mul_product);
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (state == ACQ_PLACE && mul_done) begin
      phase <= mul_product[POS_W+:SPAN_W];
    end
    if (state == ACQ_RATE && div_done) begin
      drift <= div_quotient[DIV_NUM_W-1:PERIOD_W-1] != '0 ? {1'b0, {(PERIOD_W - 1) {1'b1}}}
                                                           : div_quotient[PERIOD_W-1:0];
    end
    if (state == ACQ_PPB_RATE && div_done) begin
      frequency_size <= div_quotient[PERIOD_W-1:0];
    end
  end

  assign result_period = position_negative ? coarse_period - drift : coarse_period + drift;
  assign period_change_negative = $signed(result_period - period_q) < 0;
  assign period_change = period_change_negative ? period_q - result_period
                                                : result_period - period_q;

  // Anchor of the final pass: the coarse winner's pilot position
  always_ff @(posedge clk) begin
    if (state == ACQ_PLACE && mul_done && !fine) begin
      anchor <= best_epoch + FIXED_W'(mul_product[POS_W+:SPAN_W]);
      coarse_mid <= best_mid;
    end
  end

  // Result epoch: the final winner's pilot position at the middle of its
  // dwell. It is some hundred pilot periods old, which the servo steps over
  // with the new period.
  logic [FIXED_W-1:0] result_epoch;

  assign result_epoch = position_negative ? best_epoch - FIXED_W'(phase)
                                          : best_epoch + FIXED_W'(phase);

  // Control
  logic op_finished;

  always_comb begin
    case (state)
      ACQ_INTERP: op_finished = op_started && !div_busy && !div_start;
      ACQ_RATE, ACQ_PPB_RATE: op_finished = op_started && !div_busy && !div_start;
      ACQ_PLACE, ACQ_SCALE, ACQ_PPB_SCALE: op_finished = op_started && !mul_busy && !mul_start;
      default: op_finished = 1'b0;
    endcase
  end

  // An operation starts in the first cycle of its state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= ACQ_IDLE;
    end else begin
      state_q <= state;
    end
  end

  assign op_started = state == state_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ACQ_IDLE;
      pass <= '0;
      fine <= 1'b0;
      base_ppm <= '0;
      centre <= '0;
      hyp_count <= '0;
      clear_count <= '0;
      scan_count <= '0;
      drain_count <= '0;
      dwell_end <= '0;
      dwell_mid <= '0;
      ctl.acq_done <= 1'b0;
      ctl.acq_fail <= 1'b0;
      ctl.acq_done_pulse <= 1'b0;
      ctl.acq_fail_pulse <= 1'b0;
      ctl.acq_freq_ppb <= '0;
      ctl.acq_phase <= '0;
      handoff.valid <= 1'b0;
    end else begin
      ctl.acq_done_pulse <= 1'b0;
      ctl.acq_fail_pulse <= 1'b0;
      handoff.valid <= 1'b0;

      if (abort) begin
        state <= ACQ_IDLE;
      end else begin
        case (state)
          ACQ_IDLE: begin
            if (start) begin
              state <= ACQ_CLEAR;
              pass <= '0;
              fine <= 1'b0;
              base_ppm <= -$signed(
                  {3'b000, ctl.span_ppm > 8'(SPAN_MAX) ? 8'(SPAN_MAX) : ctl.span_ppm}
              );
              clear_count <= '0;
              ctl.acq_done <= 1'b0;
              ctl.acq_fail <= 1'b0;
            end
          end

          ACQ_CLEAR: begin
            if (!clear_count[BIN_W]) begin
              clear_count <= clear_count + 1'b1;
            end else if (recip_ready) begin
              state <= ACQ_SETUP;
              hyp_count <= '0;
            end
          end

          ACQ_SETUP: begin
            hyp_count <= hyp_count + 1'b1;
            if (hyp_count[HYP_W]) begin
              state <= ACQ_LOAD;
            end
          end

          ACQ_LOAD: begin
            state <= ACQ_CATCHUP;
          end

          // The final pass starts from an anchor in the past
          ACQ_CATCHUP: begin
            if (!any_behind) begin
              state <= ACQ_DWELL;
              dwell_end <= watermark_q + {COARSE_W'(dwell_cycles), FINE_W'(0)};
              dwell_mid <= watermark_q + {COARSE_W'(dwell_cycles >> 1), FINE_W'(0)};
            end
          end

          ACQ_DWELL: begin
            if (!time_before(lanes.watermark, dwell_end)) begin
              state <= ACQ_DRAIN;
              drain_count <= '0;
            end
          end

          ACQ_DRAIN: begin
            if (drain_count != 4'(DRAIN_CYCLES)) begin
              drain_count <= drain_count + 1'b1;
            end else if (hist_idle) begin
              state <= ACQ_SCAN;
              scan_count <= '0;
            end
          end

          ACQ_SCAN: begin
            if (scan_count != SCAN_W'(SCAN_STEPS)) begin
              scan_count <= scan_count + 1'b1;
            end
            if (scan_done) begin
              state <= ACQ_SELECT;
              hyp_count <= '0;
            end
          end

          ACQ_SELECT: begin
            hyp_count <= hyp_count + 1'b1;
            if (hyp_count[HYP_W]) begin
              hyp_count <= '0;
              if (fine) begin
                state <= ACQ_TEST;
              end else if (more_coarse) begin
                state <= ACQ_SETUP;
                base_ppm <= base_ppm + STRIDE;
                pass <= pass + 1'b1;
              end else begin
                state <= ACQ_INTERP;
              end
            end
          end

          ACQ_TEST: begin
            if (test_ok) begin
              state <= ACQ_INTERP;
            end else begin
              state <= ACQ_IDLE;
              ctl.acq_fail <= 1'b1;
              ctl.acq_fail_pulse <= 1'b1;
            end
          end

          ACQ_INTERP: begin
            if (op_finished) begin
              state <= ACQ_PLACE;
            end
          end

          ACQ_PLACE: begin
            if (op_finished) begin
              if (fine) begin
                state <= ACQ_SCALE;
              end else begin
                state  <= ACQ_SETUP;
                fine   <= 1'b1;
                centre <= best_offset;
                pass   <= FINE_PASS;
              end
            end
          end

          ACQ_SCALE: begin
            if (op_finished) begin
              state <= ACQ_RATE;
            end
          end

          ACQ_RATE: begin
            if (op_finished) begin
              state <= ACQ_PPB_SCALE;
            end
          end

          ACQ_PPB_SCALE: begin
            if (op_finished) begin
              state <= ACQ_PPB_RATE;
            end
          end

          ACQ_PPB_RATE: begin
            if (op_finished) begin
              state <= ACQ_HANDOFF;
            end
          end

          ACQ_HANDOFF: begin
            state <= ACQ_IDLE;
            handoff.valid <= 1'b1;
            ctl.acq_done <= 1'b1;
            ctl.acq_done_pulse <= 1'b1;
            ctl.acq_freq_ppb <= period_change_negative ? -frequency_size : frequency_size;
            ctl.acq_phase <= result_epoch[EPOCH_FRAC_W+:32];
          end

          default: state <= ACQ_IDLE;
        endcase
      end
    end
  end

  // Hand-off values, held until the next acquisition
  always_ff @(posedge clk) begin
    if (state == ACQ_HANDOFF) begin
      handoff.epoch <= result_epoch[FIXED_W-1-:TIME_W];
      handoff.epoch_frac <= result_epoch[EPOCH_FRAC_W-1:0];
      handoff.period <= result_period;
    end
  end

  assign ctl.acq_busy = state != ACQ_IDLE;
  assign ctl.acq_pass = pass;

endmodule
