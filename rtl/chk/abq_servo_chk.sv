// Checker of the servo: every epoch carries an exact reciprocal, open-loop
// epochs advance by exactly 256 periods, and the DCO strobe is a single
// cycle per epoch, one cycle after it
module abq_servo_chk (
    input logic clk,
    input logic rst_n,

    input logic                                           closed_mode,
    input logic                                           publish,
    input logic                                           restart,
    input abq_pkg::epoch_bundle_t                         bundle,
    input logic                                           ctl_restart,
    input abq_pkg::servo_state_e                          state,
    input logic                                           dco_strobe,
    input logic signed            [   abq_pkg::DCO_W-1:0] dco_word,
    input logic                   [                 31:0] epoch_count,
    input logic                                           recip_done,
    input logic                   [abq_pkg::PERIOD_W-1:0] recip_period,
    input logic                   [ abq_pkg::RECIP_W-1:0] recip_value,
    input abq_pkg::time_t                                 watermark
);
  import abq_pkg::*;

  localparam int unsigned FIXED_W = TIME_W + EPOCH_FRAC_W;
  localparam int unsigned WIDE_W = 2 * RECIP_W + 1;
  localparam logic [WIDE_W-1:0] TWO_63 = WIDE_W'(1) << 63;

  // R = floor(2^63 / period), or all ones where that needs 33 bits
  function automatic logic recip_exact(input logic [PERIOD_W-1:0] period,
                                       input logic [RECIP_W-1:0] recip);
    logic [WIDE_W-1:0] below;
    logic [WIDE_W-1:0] above;
    below = WIDE_W'(recip) * WIDE_W'(period);
    above = below + WIDE_W'(period);
    if (period <= PERIOD_W'(1) << (PERIOD_W - 1)) begin
      return recip == '1;
    end
    return below <= TWO_63 && above > TWO_63;
  endfunction

  assert property (@(posedge clk) disable iff (!rst_n) dco_strobe |=> !dco_strobe)
  else $error("servo: DCO strobe longer than one cycle");

  // The DCO port is registered, one cycle behind the epoch
  assert property (@(posedge clk) disable iff (!rst_n) dco_strobe == $past(publish))
  else $error("servo: DCO strobe not one cycle after an epoch");

  assert property (@(posedge clk) disable iff (!rst_n) dco_strobe |-> dco_word == $past(
      bundle.dco_word
  ))
  else $error("servo: DCO word differs from the epoch's");

  assert property (@(posedge clk) disable iff (!rst_n) ctl_restart |=> restart && !publish)
  else $error("servo: restart not passed on, or an epoch published with it");

  assert property (@(posedge clk) disable iff (!rst_n) publish |-> recip_exact(
      bundle.period, bundle.recip
  ) && (closed_mode ? bundle.state inside {SERVO_PULL_IN, SERVO_LOCKED, SERVO_HOLDOVER,
                                           SERVO_COAST} : bundle.state == SERVO_OPEN_LOOP))
  else $error("servo: epoch with a wrong reciprocal or state");

  assert property (@(posedge clk) disable iff (!rst_n) recip_done |-> recip_exact(
      recip_period, recip_value
  ))
  else $error("servo: reciprocal of %h is %h", recip_period, recip_value);

  assert property (@(posedge clk) disable iff (!rst_n)
      publish && !closed_mode |-> state == SERVO_OPEN_LOOP && !bundle.locked
          && bundle.phase_error == '0)
  else $error("servo: open-loop epoch published while idle, locked or with a phase error");

  assert property (@(posedge clk) disable iff (!rst_n) closed_mode == $past(
      closed_mode
  ) |-> epoch_count == $past(
      epoch_count
  ) + 32'(publish))
  else $error("servo: epoch count does not follow the epochs");

  // Each epoch is 256 periods of the previous one after it
  logic have_last;
  logic mode_last;
  logic [FIXED_W-1:0] last_epoch;
  logic [PERIOD_W-1:0] last_period;
  logic [PILOT_INDEX_W-1:0] last_index;
  logic [FIXED_W-1:0] expected;
  logic [FIXED_W-1:0] advance;

  assign expected = last_epoch + (FIXED_W'(last_period) << 8);
  assign advance  = {bundle.epoch, bundle.epoch_frac} - last_epoch;

  always_ff @(posedge clk) begin
    mode_last <= closed_mode;
    if (!rst_n || restart || closed_mode != mode_last) begin
      have_last <= 1'b0;
    end else if (publish) begin
      have_last <= 1'b1;
    end
    if (publish) begin
      last_epoch  <= {bundle.epoch, bundle.epoch_frac};
      last_period <= bundle.period;
      last_index  <= bundle.pilot_index;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      publish && !have_last |-> bundle.pilot_index == '0 && (closed_mode || bundle.epoch_frac == '0))
  else $error("servo: epoch 0 with index %0d", bundle.pilot_index);

  assert property (@(posedge clk) disable iff (!rst_n)
      publish && have_last |-> bundle.pilot_index == last_index + 1'b1
          && (closed_mode || {bundle.epoch, bundle.epoch_frac} == expected
          && (last_period == '0 || !advance[FIXED_W-1] && advance != '0)))
  else $error("servo: epoch %h does not follow %h", bundle.epoch, last_epoch[FIXED_W-1-:TIME_W]);

  // Timely epochs
  //
  // Once epochs run, the next one must be out before the watermark is one and
  // a half pilot periods past the newest, or the slot map would have no epoch
  // for the events that follow. Checked in closed loop, where the servo's own
  // decisions pace the epochs; open-loop benches may move the watermark
  // faster than the contract allows on purpose.
  //
  // A merge that drains a backlog moves the watermark faster than the count,
  // past pilots whose epochs the servo has not yet published. We hold the
  // check off for two pilot periods after the backlog exceeds the 13 cycles
  // within which the gate generator's reach is stated, which the
  // specification's rates never build. The backlog is measured against a
  // pace that follows the watermark up and otherwise gains one cycle a cycle.
  localparam int unsigned BACKLOG_MAX = 13;
  localparam int unsigned HOLD_OFF = 80;
  localparam int unsigned HOLD_OFF_W = $clog2(HOLD_OFF + 1);
  localparam time_t CYCLE = TIME_W'(1) << FINE_W;

  logic epochs_running;
  time_t newest_epoch;
  logic [PERIOD_W-PERIOD_FRAC_W-1:0] newest_period;
  time_t lead;
  logic late;
  time_t pace;
  time_t pace_next;
  time_t last_watermark;
  time_t backlog;
  logic [HOLD_OFF_W-1:0] drain_hold;

  always_ff @(posedge clk) begin
    if (!rst_n || restart || ctl_restart) begin
      epochs_running <= 1'b0;
    end else if (publish) begin
      epochs_running <= 1'b1;
    end
    if (publish) begin
      newest_epoch  <= bundle.epoch;
      newest_period <= bundle.period[PERIOD_W-1:PERIOD_FRAC_W];
    end
  end

  assign pace_next = pace + CYCLE;
  assign backlog = pace - watermark;

  always_ff @(posedge clk) begin
    last_watermark <= watermark;
    if (!rst_n || time_before(watermark, last_watermark)) begin
      pace <= watermark;
      drain_hold <= '0;
    end else begin
      pace <= time_before(pace_next, watermark) ? watermark : pace_next;
      if (!backlog[TIME_W-1] && backlog > TIME_W'(BACKLOG_MAX) * CYCLE) begin
        drain_hold <= HOLD_OFF_W'(HOLD_OFF);
      end else if (drain_hold != '0) begin
        drain_hold <= drain_hold - 1'b1;
      end
    end
  end

  assign lead = watermark - newest_epoch;
  assign late = !lead[TIME_W-1] && lead > TIME_W'(384) * TIME_W'(newest_period);

  a_epoch_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      epochs_running && closed_mode && !publish && drain_hold == '0 |-> !late)
  else
    $error(
        "servo: watermark %h is 1.5 pilot periods past the newest epoch %h", watermark, newest_epoch
    );

endmodule

bind abq_servo abq_servo_chk u_servo_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .closed_mode (closed_mode),
    .publish     (epoch.publish),
    .restart     (epoch.restart),
    .bundle      (epoch.bundle),
    .ctl_restart (ctl.restart),
    .state       (state),
    .dco_strobe  (dco_strobe),
    .dco_word    (dco_word),
    .epoch_count (epoch_count),
    .recip_done  (recip_done),
    .recip_period(recip_period),
    .recip_value (recip_value),
    .watermark   (lanes.watermark)
);
