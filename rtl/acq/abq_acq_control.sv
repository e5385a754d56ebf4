// Pass sequencing of the pilot acquisition and its register-facing state.
// One state machine walks each pass through clear, set-up, catch-up, dwell,
// drain, scan and select, runs the final pass around the coarse winner and
// then steps the solver through its divides and multiplies. It owns the
// status bits, the result registers and the hand-off.
module abq_acq_control (
    input logic clk,
    input logic rst_n,

    abq_servo_ctl_if.acq   ctl,
    abq_acq_handoff_if.acq handoff,

    input logic           [abq_pkg::PERIOD_W-1:0] slot_period,
    input abq_pkg::time_t                         watermark,
    input abq_pkg::time_t                         watermark_q,

    // Datapath status
    input logic                                                 recip_ready,
    input logic                                                 any_behind,
    input logic                                                 hist_idle,
    input logic                                                 scan_done,
    input logic                                                 test_ok,
    input logic                                                 op_finished,
    input logic signed [                abq_acq_pkg::OFFSET_W-1:0] best_offset,
    input logic        [                 abq_acq_pkg::FIXED_W-1:0] result_epoch,
    input logic        [                    abq_pkg::PERIOD_W-1:0] result_period,
    input logic signed [                                     31:0] freq_ppb,

    // Sequence
    output abq_acq_pkg::acq_state_e                               state,
    output logic                                                  op_started,
    output logic                                                  start,
    output logic                                                  fine,
    output logic signed             [    abq_acq_pkg::OFFSET_W-1:0] base_ppm,
    output logic signed             [    abq_acq_pkg::OFFSET_W-1:0] centre,
    output logic                    [       abq_acq_pkg::HYP_W:0] hyp_count,
    output logic                    [       abq_acq_pkg::BIN_W:0] clear_count,
    output logic                    [    abq_acq_pkg::SCAN_W-1:0] scan_count,
    output logic                                                  mid_mark,
    output abq_pkg::time_t                                        pass_mid,
    output logic                    [      abq_pkg::PERIOD_W-1:0] period_q,
    output logic                    [                        7:0] span_q,
    output logic                                                  pilot_b
);
  import abq_pkg::*;
  import abq_acq_pkg::*;

  acq_state_e state_q;
  logic abort;
  logic [7:0] span_limit;
  logic [7:0] dwell_q;
  logic [2:0] pass;
  logic [3:0] drain_count;
  time_t dwell_end;
  time_t dwell_mid;
  logic mid_seen;
  logic [DWELL_W-1:0] dwell_cycles;
  logic more_coarse;

  // Commands and settings
  assign abort = ctl.acq_abort && state != ACQ_IDLE;
  assign start = ctl.acq_start && state == ACQ_IDLE;
  assign span_limit = ctl.span_ppm > 8'(SPAN_MAX) ? 8'(SPAN_MAX) : ctl.span_ppm;

  always_ff @(posedge clk) begin
    if (start) begin
      period_q <= slot_period;
      span_q   <= span_limit;
      dwell_q  <= ctl.dwell_us;
    end
  end

  // The pilot named by SELECT at START, reset so that the lanes are never
  // compared against an unknown input
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pilot_b <= 1'b0;
    end else if (start) begin
      pilot_b <= ctl.pilot_select;
    end
  end

  // Dwell length and its middle
  assign dwell_cycles = {dwell_q, 8'd0} + {1'b0, dwell_q, 7'd0};
  assign more_coarse = base_ppm + STRIDE <= $signed({3'b000, span_q});
  assign mid_mark = state == ACQ_DWELL && !mid_seen && !time_before(watermark, dwell_mid);

  always_ff @(posedge clk) begin
    if (!rst_n || state != ACQ_DWELL) begin
      mid_seen <= 1'b0;
    end else if (mid_mark) begin
      mid_seen <= 1'b1;
    end
    if (mid_mark) begin
      pass_mid <= watermark;
    end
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

  // State machine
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
              base_ppm <= -$signed({3'b000, span_limit});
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
            if (!time_before(watermark, dwell_end)) begin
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
            ctl.acq_freq_ppb <= freq_ppb;
            ctl.acq_phase <= result_epoch[EPOCH_FRAC_W+:32];
          end

          // Never taken, because the state is reset and only given named values
          /* verilator coverage_off */
          default: state <= ACQ_IDLE;
          /* verilator coverage_on */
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
      handoff.pilot_b <= pilot_b;
    end
  end

  assign ctl.acq_busy = state != ACQ_IDLE;
  assign ctl.acq_pass = pass;

endmodule
