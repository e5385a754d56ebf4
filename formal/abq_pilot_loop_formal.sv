// Harness of the servo loop's decisions. Every input is free, and the
// script cuts the watermark compares, both phase detectors, the pilot
// errors and the pull-in's settle verdict, so the decision and update
// sequence is proved for any timing and any measurement.
module abq_pilot_loop_formal (
    input logic clk,

    // Lanes, hand-off and pilot tap
    input logic           [abq_pkg::LANES-1:0] lane_valid,
    input abq_pkg::time_t [abq_pkg::LANES-1:0] lane_time,
    input abq_pkg::time_t                      watermark,
    input logic                                handoff_valid,
    input abq_pkg::time_t                      handoff_epoch,
    input logic           [abq_pkg::LANES-1:0] pilot_a,
    input logic           [abq_pkg::LANES-1:0] pilot_b,
    input logic                                pilot_seen,
    input abq_pkg::time_t                      pilot_time,
    input abq_pkg::time_t                      watermark_late,

    // Control
    input logic                                enable,
    input logic                                restart,
    input logic                                pair_valid,
    input logic        [abq_pkg::PERIOD_W-1:0] pair_period,
    input logic        [ abq_pkg::RECIP_W-1:0] pair_recip,
    input logic        [abq_pkg::PERIOD_W-1:0] slot_period,
    input logic        [                  7:0] lock_n,
    input logic        [                  7:0] settle_limit,
    input logic        [                 15:0] lock_win,
    input logic        [                 15:0] holdover_pilots,
    input logic        [                  4:0] dco_shift,
    input logic        [                 31:0] kp,
    input logic        [                 31:0] ki,
    input logic                                hold_done,
    input logic signed [                 31:0] photon_offset,

    // Second pilot
    input logic                                      active,
    input logic                                      select,
    input logic                                      protect,
    input logic signed [abq_pkg::PILOT_OFFSET_W+1:0] offset_active,
    input logic signed [abq_pkg::PILOT_OFFSET_W+1:0] offset_other,
    input logic                                      standby_open,
    input logic                                      standby_measure,
    input logic                                      standby_seed,
    input logic                                      standby_hold,
    input logic                                      switch_now
);
  import abq_pkg::*;

  localparam int unsigned ERR_W = 38;

  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  abq_lane_if lanes ();
  abq_acq_handoff_if handoff ();
  abq_epoch_if epoch ();

  assign lanes.valid = lane_valid;
  assign lanes.watermark = watermark;
  assign lanes.ready = 1'b1;
  assign handoff.valid = handoff_valid;
  assign handoff.epoch = handoff_epoch;
  assign handoff.epoch_frac = '0;
  assign handoff.period = pair_period;
  assign handoff.pilot_b = 1'b0;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lanes.lane[lane] = '0;
      lanes.lane[lane].time_stamp = lane_time[lane];
    end
  end

  servo_state_e state;
  logic decide;
  logic lose_lock;
  logic rebase;
  logic recover;
  logic recover_other;
  logic loop_start;

  /* verilator lint_off PINCONNECTEMPTY */
  abq_servo_loop u_loop (
      .clk              (clk),
      .rst_n            (rst_n),
      .lanes            (lanes),
      .handoff          (handoff),
      .epoch            (epoch),
      .pilot_a          (pilot_a),
      .pilot_b          (pilot_b),
      .pilot_seen       (pilot_seen),
      .pilot_time       (pilot_time),
      .watermark_late   (watermark_late),
      .enable           (enable),
      .restart          (restart),
      .pair_valid       (pair_valid),
      .pair_period      (pair_period),
      .pair_recip       (pair_recip),
      .slot_period      (slot_period),
      .lock_n           (lock_n),
      .settle_limit     (settle_limit),
      .lock_win         (lock_win),
      .holdover_pilots  (holdover_pilots),
      .dco_shift        (dco_shift),
      .kp               (kp),
      .ki               (ki),
      .hold_done        (hold_done),
      .photon_offset    (photon_offset),
      .active           (active),
      .select           (select),
      .protect          (protect),
      .offset_active    (offset_active),
      .offset_other     (offset_other),
      .standby_open     (standby_open),
      .standby_measure  (standby_measure),
      .standby_seed     (standby_seed),
      .standby_hold     (standby_hold),
      .switch_now       (switch_now),
      .state            (state),
      .locked           (),
      .loop_period      (),
      .gear_restart     (),
      .gear_lock        (),
      .tick             (),
      .dco_word         (),
      .dco_strobe       (),
      .epoch_count      (),
      .miss_count       (),
      .outlier_count    (),
      .lock_loss_count  (),
      .lock_gained_pulse(),
      .lock_lost_pulse  (),
      .freq_ppb         (),
      .phase_fs         (),
      .decide           (decide),
      .lose_lock        (lose_lock),
      .rebase           (rebase),
      .recover          (recover),
      .recover_other    (recover_other),
      .active_found     (),
      .other_found      (),
      .other_error      (),
      .other_drops      (),
      .pilot_period     (),
      .start            (loop_start)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // A decision since the loop's last epoch, or since it started over
  logic dropped;
  logic decided;

  assign dropped = restart || !enable || handoff_valid || loop_start;

  always_ff @(posedge clk) begin
    if (!rst_n || dropped) begin
      decided <= 1'b0;
    end else if (decide) begin
      decided <= 1'b1;
    end else if (epoch.publish) begin
      decided <= 1'b0;
    end
  end

  // Outcome of the decision, from the pilot it measures
  logic past_valid = 1'b0;
  logic past_decide;
  logic past_recover_other;
  logic signed [ERR_W-1:0] past_active_error;
  logic signed [ERR_W-1:0] past_other_error;

  always_ff @(posedge clk) begin
    past_valid <= rst_n;
    past_decide <= decide;
    past_recover_other <= recover_other;
    past_active_error <= u_loop.u_detect.error[active];
    past_other_error <= u_loop.u_detect.error[!active];
  end

  // Cycles since the last decision, saturating
  localparam int unsigned DECIDE_GAP = 4;
  localparam int unsigned GAP_W = 3;

  logic [GAP_W-1:0] since_decide;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_decide <= '1;
    end else if (decide) begin
      since_decide <= '0;
    end else if (since_decide != '1) begin
      since_decide <= since_decide + 1'b1;
    end
  end

  // One decision per period of the loop, decisions apart, lock lost and
  // recoveries only at decisions
  always_comb begin
    if (rst_n) begin
      if (decide) begin
        assert (!decided);
        assert (since_decide >= GAP_W'(DECIDE_GAP - 1));
      end
      assert (!lose_lock || decide);
      assert (!rebase || lose_lock);
      assert (!recover || decide && state == SERVO_COAST);
      assert (!recover_other || recover);
      assert (!(loop_start && decide));
    end
  end

  // Reachability: a second decision after the epoch of the first, and one
  // in LOCKED
  logic decided_before;

  always_ff @(posedge clk) begin
    if (!rst_n || dropped) begin
      decided_before <= 1'b0;
    end else if (decide) begin
      decided_before <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (decide && decided_before);
      cover (decide && decided_before && state == SERVO_LOCKED);
    end
  end

  // Lemmas: the update runs one stage at a time between a decision and the
  // epoch it publishes, after a catch-up when it rebases, and the decision
  // is remembered until that epoch
  localparam logic [1:0] PHASE_CATCH = 2'd1;
  localparam logic [1:0] PHASE_SEARCH = 2'd2;
  localparam logic [1:0] PHASE_UPDATE = 2'd3;
  localparam int unsigned SETTLE_CYCLES = 5;

  always_comb begin
    if (rst_n) begin
      if (u_loop.loop_phase == PHASE_UPDATE) begin
        assert (u_loop.stage != '0 && (u_loop.stage & (u_loop.stage - 1'b1)) == '0);
        assert (decided);
      end else begin
        assert (u_loop.stage == '0);
      end
      if (decided) begin
        assert (u_loop.loop_phase == PHASE_UPDATE || u_loop.loop_phase == PHASE_CATCH
                || u_loop.loop_phase == PHASE_SEARCH && epoch.publish
                && u_loop.settle == 3'(SETTLE_CYCLES));
      end
    end
  end

  // The outcome applied at a decision is the active pilot's, or the other
  // pilot's when the loop recovers from COAST onto it
  always_comb begin
    if (rst_n && past_valid && past_decide) begin
      if (!u_loop.error_measured) begin
        assert (u_loop.error_apply == '0);
      end else if (past_recover_other) begin
        assert (u_loop.error_apply == past_other_error);
      end else begin
        assert (u_loop.error_apply == past_active_error);
      end
    end
  end

endmodule
