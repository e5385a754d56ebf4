// Checker of the pilot acquisition: status and hand-off pulses, lockstep of
// the hypotheses and the interpolation range
module abq_pilot_acq_chk (
    input logic clk,
    input logic rst_n,

    input logic                 acq_start,
    input logic                 acq_abort,
    input logic                 acq_busy,
    input logic                 acq_done,
    input logic                 acq_fail,
    input logic           [2:0] acq_pass,
    input logic                 done_pulse,
    input logic                 fail_pulse,
    input logic                 handoff_valid,
    input abq_pkg::time_t       handoff_epoch,
    input abq_pkg::time_t       watermark,
    input logic           [7:0] nco_bin_valid,
    input logic           [7:0] scan_finished,
    input logic                 placing,
    input logic signed    [8:0] delta,

    // Pilot select
    input logic                                            start,
    input logic                                            pilot_select,
    input logic                                            pilot_b,
    input logic                                            handoff_pilot_b,
    input logic                                            pilot_valid,
    input logic [abq_pkg::LANES-1:0]                       lane_valid,
    input logic [abq_pkg::LANES-1:0][abq_pkg::INPUT_W-1:0] lane_input
);
  import abq_pkg::*;

  // Properties that look back or ahead start one cycle after a reset
  logic out_of_reset;

  abq_chk_reset u_reset (
      .clk         (clk),
      .rst_n       (rst_n),
      .out_of_reset(out_of_reset)
  );

  // Status and hand-off
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset && handoff_valid |=> !handoff_valid)
  else $error("acq: hand-off valid longer than one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) handoff_valid == done_pulse)
  else $error("acq: hand-off without the done pulse or the reverse");

  assert property (@(posedge clk) disable iff (!rst_n) !(done_pulse && fail_pulse))
  else $error("acq: done and fail pulses together");

  assert property (@(posedge clk) disable iff (!rst_n)
      done_pulse |-> acq_done && !acq_fail && !acq_busy)
  else $error("acq: done pulse with busy %0b done %0b fail %0b", acq_busy, acq_done, acq_fail);

  assert property (@(posedge clk) disable iff (!rst_n)
      fail_pulse |-> acq_fail && !acq_done && !acq_busy)
  else $error("acq: fail pulse with busy %0b done %0b fail %0b", acq_busy, acq_done, acq_fail);

  assert property (@(posedge clk) disable iff (!rst_n) !(acq_done && acq_fail))
  else $error("acq: DONE and FAIL both set");

  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset && $fell(
      acq_busy
  ) |-> done_pulse || fail_pulse || $past(
      acq_abort
  ))
  else $error("acq: BUSY fell without a result or an abort");

  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset && !acq_busy && acq_start && !acq_abort |=> acq_busy && !acq_done && !acq_fail)
  else $error("acq: START not taken");

  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset && acq_busy && $past(
      acq_busy
  ) && acq_pass != $past(
      acq_pass
  ) |-> acq_pass == $past(
      acq_pass
  ) + 3'd1 || acq_pass == 3'd7)
  else $error("acq: pass %0d after pass %0d", acq_pass, $past(acq_pass));

  assert property (@(posedge clk) disable iff (!rst_n) handoff_valid |-> !time_before(
      watermark, handoff_epoch
  ))
  else $error("acq: hand-off epoch %h after the watermark %h", handoff_epoch, watermark);

  // One pilot per run: the one SELECT named at START, handed over with the result
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset && start |=> pilot_b == $past(
      pilot_select
  ))
  else $error("acq: pilot %0b taken, SELECT was %0b at START", pilot_b, $past(pilot_select));

  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset && acq_busy && !start |=> $stable(
      pilot_b
  ))
  else $error("acq: pilot changed during a run");

  assert property (@(posedge clk) disable iff (!rst_n) handoff_valid |-> handoff_pilot_b == pilot_b)
  else $error("acq: hand-off names pilot %0b, the run used %0b", handoff_pilot_b, pilot_b);

  logic [abq_pkg::INPUT_W-1:0] chosen_input;
  logic [  abq_pkg::LANES-1:0] lane_chosen;

  assign chosen_input = pilot_b ? abq_pkg::INPUT_W'(abq_pkg::PILOT_B_INPUT)
                                : abq_pkg::INPUT_W'(abq_pkg::PILOT_INPUT);

  for (genvar l = 0; l < abq_pkg::LANES; l++) begin : g_lane
    assign lane_chosen[l] = lane_valid[l] && lane_input[l] == chosen_input;
  end

  assert property (@(posedge clk) disable iff (!rst_n) pilot_valid |-> |lane_chosen)
  else
    $error("acq: an event of input %0d or %0d folded as the pilot", lane_input[0], lane_input[1]);

  // Hypotheses run in lockstep
  assert property (@(posedge clk) disable iff (!rst_n) nco_bin_valid == '0 || nco_bin_valid == '1)
  else $error("acq: hypotheses out of step");

  assert property (@(posedge clk) disable iff (!rst_n) scan_finished == '0 || scan_finished == '1)
  else $error("acq: scans out of step");

  // Interpolation stays within half a bin
  assert property (@(posedge clk) disable iff (!rst_n)
      placing |-> delta <= 9'sd128 && delta >= -9'sd128)
  else $error("acq: interpolation %0d out of half a bin", delta);

endmodule

bind abq_pilot_acq abq_pilot_acq_chk u_pilot_acq_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .acq_start      (ctl.acq_start),
    .acq_abort      (ctl.acq_abort),
    .acq_busy       (ctl.acq_busy),
    .acq_done       (ctl.acq_done),
    .acq_fail       (ctl.acq_fail),
    .acq_pass       (ctl.acq_pass),
    .done_pulse     (ctl.acq_done_pulse),
    .fail_pulse     (ctl.acq_fail_pulse),
    .handoff_valid  (handoff.valid),
    .handoff_epoch  (handoff.epoch),
    .watermark      (lanes.watermark),
    .nco_bin_valid  (nco_bin_valid),
    .scan_finished  (scan_finished),
    .placing        (state == abq_acq_pkg::ACQ_PLACE),
    .delta          (u_solve.delta),
    .start          (start),
    .pilot_select   (ctl.pilot_select),
    .pilot_b        (pilot_b),
    .handoff_pilot_b(handoff.pilot_b),
    .pilot_valid    (pilot_valid),
    .lane_valid     (lanes.valid),
    .lane_input     ({lanes.lane[1].input_id, lanes.lane[0].input_id})
);
