// Harness of the servo's switch control and standby detector. The loop's
// side is free within the loop's own rules, the register settings are free
// and constant after reset, and a reference model of the standby, written
// from the specification, says when it is QUALIFIED.
module abq_pilot_switch_formal (
    input logic clk,

    // Register file
    input logic                                select,
    input logic                                protect,
    input logic                                auto_switch,
    input logic                                switch_request,
    input logic [abq_pkg::SWITCH_MISSES_W-1:0] switch_misses,
    input logic [    abq_pkg::QUALIFY_N_W-1:0] qualify_n,
    input logic [     abq_pkg::AVG_LOG2_W-1:0] avg_log2,

    // Loop
    input logic [2:0] state_code,
    input logic       clear,
    input logic       start,
    input logic       handoff,
    input logic       handoff_pilot,
    input logic       decide,
    input logic       lose_lock,
    input logic       rebase,
    input logic       recover,
    input logic       recover_other,
    input logic       active_found,
    input logic       other_found,
    input logic [1:0] other_drops,
    input logic       publish,

    // Events of the other pilot on the lanes
    input logic [abq_pkg::LANES-1:0] other_event
);
  import abq_pkg::*;

  localparam int unsigned D_W = PILOT_OFFSET_W + 2;
  localparam int unsigned ERR_W = 38;
  // Cycles after reset before the settings in effect are valid, and the
  // shortest gap between two decisions that the loop guarantees
  localparam int unsigned SETTLE = 3;
  localparam int unsigned DECIDE_GAP = 4;
  localparam int unsigned AGE_W = 3;

  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  servo_state_e state;
  logic running;
  logic run;

  assign state   = servo_state_e'(state_code);
  assign running = state == SERVO_LOCKED || state == SERVO_HOLDOVER;
  assign run     = protect && running;

  // Lanes: only the other pilot's flags and times matter here
  abq_lane_if lanes ();

  assign lanes.valid = other_event;
  assign lanes.watermark = '0;
  assign lanes.ready = 1'b1;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lanes.lane[lane] = '0;
    end
  end

  // Units under proof
  logic active;
  logic switch_now;
  logic release_standby;
  logic signed [D_W-1:0] offset_active;
  logic signed [D_W-1:0] offset_other;
  logic signed [D_W-1:0] offset_a;
  logic signed [D_W-1:0] offset_b;
  logic active_load;
  logic switch_pulse;
  logic refused_pulse;
  logic [31:0] switch_count;
  standby_state_e standby_state;
  logic standby_open;
  logic standby_measure;
  logic standby_seed;
  logic standby_hold;
  logic qualified;
  logic seed_write;
  logic mean_write;
  logic signed [D_W-1:0] write_value;
  logic [31:0] miss_count;

  abq_servo_switch u_switch (
      .clk            (clk),
      .rst_n          (rst_n),
      .select         (select),
      .protect        (protect),
      .auto_switch    (auto_switch),
      .switch_request (switch_request),
      .switch_misses  (switch_misses),
      .state          (state),
      .clear          (clear),
      .start          (start),
      .handoff        (handoff),
      .handoff_pilot  (handoff_pilot),
      .decide         (decide),
      .lose_lock      (lose_lock),
      .rebase         (rebase),
      .recover        (recover),
      .recover_other  (recover_other),
      .active_found   (active_found),
      .pilot_period   ('0),
      .qualified      (qualified),
      .seed_write     (seed_write),
      .mean_write     (mean_write),
      .write_value    (write_value),
      .active         (active),
      .switch_now     (switch_now),
      .release_standby(release_standby),
      .offset_active  (offset_active),
      .offset_other   (offset_other),
      .offset_a       (offset_a),
      .offset_b       (offset_b),
      .active_load    (active_load),
      .switch_pulse   (switch_pulse),
      .refused_pulse  (refused_pulse),
      .switch_count   (switch_count)
  );

  abq_servo_standby #(
      .ERR_W(ERR_W)
  ) u_standby (
      .clk            (clk),
      .rst_n          (rst_n),
      .lanes          (lanes),
      .pilot_other    (other_event),
      .run            (run),
      .clear          (clear),
      .release_standby(release_standby),
      .decide         (decide),
      .lose_lock      (lose_lock),
      .found          (other_found),
      .error          ('0),
      .drops          (other_drops),
      .offset         (offset_other),
      .pilot_period   ('0),
      .publish        (publish),
      .epoch          ('0),
      .epoch_frac     ('0),
      .qualify_n      (qualify_n),
      .avg_log2       (avg_log2),
      .switch_misses  (switch_misses),
      .state          (standby_state),
      .open           (standby_open),
      .measure        (standby_measure),
      .seed           (standby_seed),
      .hold           (standby_hold),
      .qualified      (qualified),
      .seed_write     (seed_write),
      .mean_write     (mean_write),
      .write_value    (write_value),
      .miss_count     (miss_count)
  );

  // Cycles since reset and since the last decision, saturating
  logic [AGE_W-1:0] age;
  logic [AGE_W-1:0] since_decide;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age <= '0;
      since_decide <= '1;
    end else begin
      if (age != '1) begin
        age <= age + 1'b1;
      end
      if (decide) begin
        since_decide <= '0;
      end else if (since_decide != '1) begin
        since_decide <= since_decide + 1'b1;
      end
    end
  end

  // The loop's rules: a valid state, nothing running until the settings
  // have settled, decisions apart, lock lost and recoveries only at
  // decisions, a rebase only with a loss of lock and a recovery only in
  // COAST
  always_comb begin
    assume (state_code <= 3'(SERVO_COAST));
    if (age < AGE_W'(SETTLE)) begin
      assume (!running && !decide);
    end
    if (decide) begin
      assume (since_decide >= AGE_W'(DECIDE_GAP));
    end
    assume (!lose_lock || decide);
    assume (!rebase || lose_lock);
    assume (!recover || decide && state == SERVO_COAST);
    assume (!recover_other || recover);
    assume (!(start && decide));
  end

  // Settings constant after reset
  logic [SWITCH_MISSES_W-1:0] misses_first;
  logic [QUALIFY_N_W-1:0] qualify_first;
  logic [AVG_LOG2_W-1:0] avg_first;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      misses_first <= switch_misses;
      qualify_first <= qualify_n;
      avg_first <= avg_log2;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (switch_misses == misses_first);
      assume (qualify_n == qualify_first);
      assume (avg_log2 == avg_first);
    end
  end

  // Settings in effect, from the specification's floors and ceilings
  logic [SWITCH_MISSES_W-1:0] misses_effect;
  logic [AVG_LOG2_W-1:0] avg_effect;
  logic [QUALIFY_N_W:0] qualify_effect;

  assign misses_effect = switch_misses < SWITCH_MISSES_W'(SWITCH_MISSES_FLOOR)
      ? SWITCH_MISSES_W'(SWITCH_MISSES_FLOOR) : switch_misses;
  assign avg_effect = avg_log2 == '0 ? AVG_LOG2_W'(1)
      : avg_log2 > AVG_LOG2_W'(AVG_LOG2_MAX) ? AVG_LOG2_W'(AVG_LOG2_MAX) : avg_log2;
  assign qualify_effect = {1'b0, qualify_n} < (QUALIFY_N_W + 1)'(1) << avg_effect
      ? (QUALIFY_N_W + 1)'(1) << avg_effect : {1'b0, qualify_n};

  // Reference model of the standby. The first event in ABSENT seeds it, the
  // first decision after the seed passes it by, each later decision that
  // keeps lock measures it, QUALIFY_N measurements since the seed qualify it
  // and SWITCH_MISSES misses in a row make it ABSENT.
  standby_state_e model_state;
  standby_state_e model_next;
  logic [QUALIFY_N_W-1:0] model_count;
  logic [QUALIFY_N_W-1:0] count_next;
  logic [SWITCH_MISSES_W-1:0] model_misses;
  logic [SWITCH_MISSES_W-1:0] misses_next;
  logic model_stop;
  logic model_seed;
  logic model_hold;
  logic model_measure;

  assign model_stop = clear || release_standby || !run;
  assign model_seed = run && model_state == STANDBY_ABSENT && !clear && !release_standby
      && |other_event;
  assign model_measure = decide && run && model_state != STANDBY_ABSENT && !model_hold
      && !lose_lock;

  always_comb begin
    model_next  = model_state;
    count_next  = model_count;
    misses_next = model_misses;
    if (model_seed) begin
      model_next  = STANDBY_SEEDING;
      count_next  = '0;
      misses_next = '0;
    end else if (model_measure) begin
      if (other_found) begin
        misses_next = '0;
        if (model_count != '1) begin
          count_next = model_count + 1'b1;
        end
        if ({1'b0, model_count} + 1'b1 >= qualify_effect) begin
          model_next = STANDBY_QUALIFIED;
        end
      end else begin
        if (model_misses != '1) begin
          misses_next = model_misses + 1'b1;
        end
        if ({1'b0, model_misses} + 1'b1 >= {1'b0, misses_effect}) begin
          model_next = STANDBY_ABSENT;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear || !run) begin
      model_hold <= 1'b0;
    end else if (model_seed) begin
      model_hold <= 1'b1;
    end else if (decide) begin
      model_hold <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || model_stop) begin
      model_state  <= STANDBY_ABSENT;
      model_count  <= '0;
      model_misses <= '0;
    end else begin
      model_state  <= model_next;
      model_count  <= count_next;
      model_misses <= misses_next;
    end
  end

  // Readiness one cycle late, as the detector registers it
  logic [QUALIFY_N_W-1:0] model_count_q;
  logic [SWITCH_MISSES_W-1:0] model_misses_q;

  always_ff @(posedge clk) begin
    model_count_q  <= model_count;
    model_misses_q <= model_misses;
  end

  // Harness history
  logic past_valid = 1'b0;
  logic past_switch;
  logic past_active;
  logic past_forced;
  logic past_recover_other;
  logic past_request_alone;
  logic past_dropped;
  logic past_running;
  logic [31:0] past_count;

  always_ff @(posedge clk) begin
    past_valid <= rst_n;
    past_switch <= switch_now;
    past_active <= active;
    past_forced <= handoff || start || state == SERVO_IDLE;
    past_recover_other <= recover_other;
    past_request_alone <= switch_request && !running;
    past_dropped <= clear || start || handoff;
    past_running <= running;
    past_count <= switch_count;
  end

  // A switch only at a decision that keeps lock, in LOCKED or HOLDOVER,
  // and only to a standby that this decision leaves QUALIFIED
  always_comb begin
    if (rst_n && switch_now) begin
      assert (decide);
      assert (running && !lose_lock);
      assert (model_next == STANDBY_QUALIFIED);
      assert (model_state != STANDBY_ABSENT);
    end
  end

  // The active pilot moves only at a switch, a recovery on the other pilot,
  // a start, a hand-off or in IDLE, and a switch moves it once
  always_comb begin
    if (rst_n && past_valid) begin
      if (active != past_active) begin
        assert (past_switch || past_recover_other || past_forced);
      end
      if (past_switch && !past_forced) begin
        assert (active != past_active);
      end
    end
  end

  // Each switch is announced, loads SELECT, counts once and frees the
  // standby; nothing else counts
  always_comb begin
    if (rst_n && past_valid) begin
      assert (switch_pulse == past_switch);
      assert (release_standby == past_switch);
      assert (!past_switch || active_load);
      if (past_switch && past_count != '1) begin
        assert (switch_count == past_count + 1'b1);
      end else begin
        assert (switch_count == past_count);
      end
    end
  end

  // A request outside LOCKED and HOLDOVER is refused in the next cycle. A
  // switch is never also refused, unless a restart, start or hand-off in the
  // same cycle drops the request as well.
  always_comb begin
    if (rst_n && past_valid) begin
      if (past_request_alone) begin
        assert (refused_pulse);
      end
      if (past_switch) begin
        assert (!refused_pulse || past_request_alone || past_dropped);
      end
    end
  end

  // Every request taken in LOCKED or HOLDOVER is answered at the first
  // decision after it, and no switch meets a restart, start or hand-off
  logic request_owed;
  logic past_owed_decision;

  always_ff @(posedge clk) begin
    if (!rst_n || clear || start || handoff) begin
      request_owed <= 1'b0;
    end else if (switch_request && running) begin
      request_owed <= 1'b1;
    end else if (decide) begin
      request_owed <= 1'b0;
    end
    past_owed_decision <= rst_n && request_owed && decide && !(clear || start || handoff);
  end

  always_comb begin
    if (rst_n && past_valid) begin
      if (past_owed_decision) begin
        assert (switch_pulse || refused_pulse);
      end
      assert (u_switch.request_pending == request_owed);
      if (clear || start || handoff) begin
        assert (!switch_now);
      end
    end
  end

  // Reachability: a switch on a standby already QUALIFIED and on the
  // decision that qualifies it, and a refusal at a decision
  always_comb begin
    if (rst_n && past_valid) begin
      cover (switch_now && model_state == STANDBY_QUALIFIED);
      cover (switch_now && model_state == STANDBY_SEEDING);
      cover (refused_pulse && !past_request_alone && !past_dropped);
    end
  end

  // Lemmas: the standby follows its model, and the settings in effect are
  // the specification's once settled
  always_comb begin
    if (rst_n) begin
      assert (standby_state == model_state);
      assert (u_standby.measured == model_count);
      assert (u_standby.miss_run == model_misses);
      assert (model_state == STANDBY_ABSENT || model_state == STANDBY_SEEDING
              || model_state == STANDBY_QUALIFIED);
      assert (standby_hold == model_hold);
      if (age > AGE_W'(SETTLE)) begin
        assert (u_standby.qualify_ready == {1'b0, model_count_q} + 1'b1 >= qualify_effect);
        assert (u_standby.absent_ready == {1'b0, model_misses_q} + 1'b1 >= {1'b0, misses_effect});
      end
      if (age >= AGE_W'(SETTLE) && model_state == STANDBY_SEEDING) begin
        assert ({1'b0, model_count} < qualify_effect);
      end
      if (age >= AGE_W'(SETTLE) && model_state != STANDBY_ABSENT) begin
        assert (model_misses < misses_effect);
      end
      if (age >= AGE_W'(SETTLE)) begin
        assert (u_switch.misses_in_effect == misses_effect);
        assert (u_standby.misses_in_effect == misses_effect);
        assert (u_standby.avg_in_effect == avg_effect);
        assert (u_standby.qualify_in_effect == qualify_effect);
      end
    end
  end

endmodule
