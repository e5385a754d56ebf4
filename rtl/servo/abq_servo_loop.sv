// Closed servo loop. Each pilot has its own phase detector, and the active
// pilot's is searched around the epoch plus the active offset. Once the
// watermark has passed the decision point, the nearest event inside the
// acceptance window decides the pilot, or the pilot is missing, and the
// lock states move. The PI update then runs through a ten-stage pipeline
// (products over five stages, saturating F and phi, N += 256 F, E = N + phi
// over two stages), so the next bundle goes out about fourteen cycles after
// the crossing.
module abq_servo_loop #(
    parameter int unsigned FREQ_SPAN   = 32'h0004_0000,
    parameter int unsigned PHASE_LIMIT = 32'h0000_8000
) (
    input logic clk,
    input logic rst_n,

    abq_lane_if.monitor      lanes,
    abq_acq_handoff_if.servo handoff,
    abq_epoch_if.servo       epoch,

    // Pilot tap
    input logic           [abq_pkg::LANES-1:0] pilot_a,
    input logic           [abq_pkg::LANES-1:0] pilot_b,
    input logic                                pilot_seen,
    input abq_pkg::time_t                      pilot_time,
    input abq_pkg::time_t                      watermark_late,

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
    input logic                                      switch_now,

    output abq_pkg::servo_state_e                         state,
    output logic                                          locked,
    output logic                  [abq_pkg::PERIOD_W-1:0] loop_period,
    output logic                                          gear_restart,
    output logic                                          gear_lock,
    output logic                                          tick,
    output logic signed           [   abq_pkg::DCO_W-1:0] dco_word,
    output logic                                          dco_strobe,
    output logic                  [                 31:0] epoch_count,
    output logic                  [                 31:0] miss_count,
    output logic                  [                 31:0] outlier_count,
    output logic                  [                 31:0] lock_loss_count,
    output logic                                          lock_gained_pulse,
    output logic                                          lock_lost_pulse,
    output logic signed           [                 31:0] freq_ppb,
    output logic signed           [                 31:0] phase_fs,

    output logic                                      decide,
    output logic                                      lose_lock,
    output logic                                      rebase,
    output logic                                      recover,
    output logic                                      recover_other,
    output logic                                      active_found,
    output logic                                      other_found,
    output logic signed [                       37:0] other_error,
    output logic        [                        1:0] other_drops,
    output logic        [abq_pkg::PILOT_OFFSET_W+1:0] pilot_period,
    output logic                                      start,
    output logic signed [                       31:0] photon_used
);
  import abq_pkg::*;

  localparam int unsigned FRAC_W = 32;
  localparam int unsigned FIXED_W = TIME_W + FRAC_W;
  localparam int unsigned ACC_W = 64;
  localparam int unsigned F_FRAC_W = PERIOD_FRAC_W + 32;
  localparam int unsigned E_FRAC_W = 16;
  localparam int unsigned ERR_W = 38;
  localparam int unsigned OFFSET_W = 21;
  localparam int unsigned HALF_W = 17;
  localparam int unsigned QUEUE_DEPTH = 8;
  // A change of N reaches behind exactly five cycles later (two for E, then
  // ref_base, ref_begin and behind), so the catch-up waits that long
  localparam int unsigned SETTLE_CYCLES = 5;
  localparam int unsigned PRODUCT_STAGES = 5;
  localparam int unsigned UPDATE_STAGE = PRODUCT_STAGES;
  localparam int unsigned PIPE_STAGES = UPDATE_STAGE + 5;
  localparam int unsigned KP_SHIFT = 16;
  localparam int unsigned KI_SHIFT = 10;
  localparam int unsigned STEP_SHIFT = F_FRAC_W - 8 - FRAC_W;
  localparam int unsigned HALF_LSB = F_FRAC_W - 7;
  localparam int unsigned E_PART_W = ACC_W / 2;
  localparam int unsigned E_TOP_W = FIXED_W - 2 * E_PART_W;
  localparam logic signed [ACC_W+1:0] PHI_HIGH = (ACC_W + 2)'(PHASE_LIMIT) <<< FRAC_W;
  localparam logic signed [ACC_W+1:0] PHI_LOW = -PHI_HIGH;
  localparam logic signed [DCO_W-1:0] DCO_MAX = {1'b0, {(DCO_W - 1) {1'b1}}};
  localparam logic signed [DCO_W-1:0] DCO_MIN = {1'b1, {(DCO_W - 1) {1'b0}}};

  typedef enum logic [1:0] {
    PHASE_IDLE,
    PHASE_CATCH,
    PHASE_SEARCH,
    PHASE_UPDATE
  } loop_phase_e;

  loop_phase_e loop_phase;

  // Loop accumulators
  logic [FIXED_W-1:0] n_acc;
  logic signed [ACC_W-1:0] phi;
  logic [ACC_W-1:0] freq;
  logic [ACC_W-1:0] freq_low;
  logic [ACC_W-1:0] freq_high;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [FIXED_W-1:0] e_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [E_PART_W-1:0] e_low;
  logic [E_PART_W-1:0] e_mid;
  logic [E_TOP_W-1:0] e_top;
  logic e_low_carry;
  logic e_mid_carry;
  logic e_top_carry;
  logic signed [31:0] offset_used;
  time_t ref_base;
  time_t ref_begin;
  time_t ref_end;
  logic [HALF_W-1:0] half;
  logic [2:0] settle;

  // Watermark and first pilot
  logic crossed;
  logic behind;
  logic take_first;
  logic take_handoff;
  logic stop;

  // Phase detectors of both pilots, as the active and the other
  localparam int unsigned D_W = PILOT_OFFSET_W + 2;
  logic queue_open;
  logic search;
  logic clear;
  logic coast_watch;
  logic other_on;
  logic other_open;
  logic other_flush;
  logic active_ready;
  logic other_ready;
  logic active_outside;
  logic signed [OFFSET_W-1:0] other_offset;
  logic [1:0] other_drops_raw;
  logic signed [ERR_W-1:0] active_error;
  logic [HALF_W-1:0] window;
  logic [HALF_W-1:0] other_window;
  logic [HALF_W:0] end_reach;
  logic best_valid;
  logic signed [OFFSET_W-1:0] best_offset;
  logic [OFFSET_W-1:0] best_abs;
  logic region_outlier;
  logic [1:0] drop_count;
  logic prev_other_good;
  logic signed [OFFSET_W-1:0] prev_other_offset;
  logic signed [OFFSET_W:0] other_step;
  logic [OFFSET_W-1:0] other_step_abs;
  logic other_agree;
  logic signed [D_W-1:0] rebase_offset;
  logic rebase_pending;
  logic rebasing;
  logic rebase_restart;
  logic [FIXED_W-1:0] n_step;

  // Decision
  logic apply;
  logic lock_good;
  logic agree;
  logic prev_good;
  logic signed [OFFSET_W-1:0] prev_offset;
  logic signed [OFFSET_W:0] offset_step;
  logic [OFFSET_W-1:0] step_abs;
  logic [7:0] good_run;
  logic [7:0] bad_run;
  logic [15:0] miss_run;
  logic count_miss;
  logic count_loss;
  logic [1:0] outlier_step;
  logic lock_reached;
  logic settled;
  logic signed [ERR_W-1:0] error_now;

  // Update pipeline
  logic [PIPE_STAGES-1:0] stage;
  logic signed [ERR_W-1:0] error_apply;
  logic signed [ERR_W-1:0] error_last;
  logic error_measured;
  logic signed [ERR_W+32:0] kp_product_late;
  logic signed [ERR_W+32:0] ki_product_late;
  logic signed [ACC_W+1:0] phi_step;
  logic signed [ACC_W+1:0] freq_step;
  logic [ACC_W-1:0] phi_next;
  logic [ACC_W-1:0] freq_next;
  logic publish_now;
  logic [PILOT_INDEX_W-1:0] pilot_index;
  logic [PERIOD_W-1:0] dco_period;
  logic signed [PERIOD_W:0] dco_error;
  logic signed [PERIOD_W:0] dco_shifted;
  logic signed [DCO_W-1:0] dco_next;

  assign stop = restart || !enable;
  assign e_top_carry = e_mid_carry || e_low_carry && e_mid == '1;
  assign loop_period = freq[ACC_W-1-:PERIOD_W];
  assign pilot_period = freq[ACC_W-1-:PILOT_OFFSET_W+2];

  // Watermark against the region, and the first-pilot start
  always_ff @(posedge clk) begin
    crossed <= !time_before(watermark_late, ref_end);
    behind  <= !time_before(watermark_late, ref_begin);
  end

  assign take_handoff = enable && !restart && handoff.valid;
  assign start = take_first;
  assign photon_used = offset_used;
  assign take_first = loop_phase == PHASE_IDLE && enable && !restart && !handoff.valid
      && pair_valid && pilot_seen;

  // Detectors: the active pilot's while the loop runs, the other's for the
  // standby and, while PROTECT is set, for a recovery from COAST
  assign queue_open = loop_phase == PHASE_SEARCH || loop_phase == PHASE_UPDATE
      || loop_phase == PHASE_CATCH && rebasing
      || loop_phase == PHASE_IDLE && enable && !restart && pair_valid && !pilot_seen;
  assign search = loop_phase == PHASE_SEARCH && settle == '0;
  assign clear = decide || take_first;
  assign coast_watch = protect && state == SERVO_COAST;
  assign other_on = standby_measure || coast_watch;
  assign other_open = other_on || standby_open || standby_seed;
  assign other_flush = stop || take_handoff || take_first || !other_open;
  assign window = state == SERVO_LOCKED || state == SERVO_HOLDOVER ? HALF_W'(lock_win) : half;
  assign other_window = coast_watch ? half : HALF_W'(lock_win);

  abq_servo_detect #(
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .OFFSET_W   (OFFSET_W),
      .HALF_W     (HALF_W),
      .ERR_W      (ERR_W)
  ) u_detect (
      .clk           (clk),
      .rst_n         (rst_n),
      .lanes         (lanes),
      .pilot_a       (pilot_a),
      .pilot_b       (pilot_b),
      .active        (active),
      .active_open   (queue_open),
      .active_flush  (stop || take_handoff),
      .other_open    (other_open),
      .other_flush   (other_flush),
      .other_hold    (standby_hold),
      .other_centred (coast_watch),
      .other_measure (standby_measure),
      .search        (search),
      .clear         (clear),
      .photon_offset (offset_used),
      .offset_active (offset_active),
      .offset_other  (offset_other),
      .epoch         (e_full[FRAC_W+:TIME_W]),
      .epoch_frac    (e_full[FRAC_W-1-:E_FRAC_W]),
      .half          (half),
      .window        (window),
      .other_window  (other_window),
      .active_ready  (active_ready),
      .other_ready   (other_ready),
      .best_valid    (best_valid),
      .best_offset   (best_offset),
      .best_abs      (best_abs),
      .region_outlier(region_outlier),
      .active_outside(active_outside),
      .drop_count    (drop_count),
      .other_found   (other_found),
      .other_offset  (other_offset),
      .other_drops   (other_drops_raw),
      .active_error  (active_error),
      .other_error   (other_error),
      .end_reach     (end_reach)
  );

  assign other_drops = other_open ? other_drops_raw : '0;

  // Decide once the watermark has passed the decision point and every
  // queued pilot before it has been looked at
  assign decide = search && crossed && active_ready && (!other_on || !standby_hold && other_ready);
  assign error_now = active_error;
  assign lock_good = best_valid && best_abs < OFFSET_W'(lock_win);
  assign offset_step = (OFFSET_W + 1)'(best_offset) - (OFFSET_W + 1)'(prev_offset);
  assign lock_reached = hold_done && settled && lock_good
      && {1'b0, good_run} + 1'b1 >= {1'b0, lock_n};
  assign step_abs = offset_step[OFFSET_W] ? OFFSET_W'(-offset_step) : OFFSET_W'(offset_step);
  assign agree = best_valid && prev_good && step_abs < OFFSET_W'(lock_win);

  // Settling of the pull-in, measured afresh at every entry to PULL_IN
  abq_servo_settle #(
      .ERR_W     (ERR_W),
      .ERR_FRAC_W(E_FRAC_W)
  ) u_settle (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (stop || take_first || take_handoff || state != SERVO_PULL_IN),
      .sample (decide && state == SERVO_PULL_IN && best_valid),
      .error  (error_now),
      .limit  (settle_limit),
      .settled(settled)
  );

  // The other pilot in COAST, and which pilot a recovery follows
  assign other_step = (OFFSET_W + 1)'(other_offset) - (OFFSET_W + 1)'(prev_other_offset);
  assign other_step_abs = other_step[OFFSET_W] ? OFFSET_W'(-other_step) : OFFSET_W'(other_step);
  assign other_agree = coast_watch && other_found && prev_other_good
      && other_step_abs < OFFSET_W'(lock_win);
  assign recover = decide && state == SERVO_COAST && (agree || other_agree);
  assign recover_other = recover && other_agree && (!agree || select != active);
  assign active_found = best_valid;
  assign lose_lock = count_loss;
  assign rebase = count_loss && offset_active != '0;

  always_comb begin
    apply = 1'b0;
    count_miss = 1'b0;
    count_loss = 1'b0;
    if (decide) begin
      case (state)
        SERVO_PULL_IN: begin
          apply = best_valid;
          count_miss = !best_valid;
        end
        SERVO_LOCKED: begin
          apply = best_valid;
          count_miss = !best_valid && !region_outlier;
          count_loss = !best_valid && (region_outlier ? {1'b0, bad_run} + 1'b1 >= {1'b0, lock_n}
              : {1'b0, miss_run} + 1'b1 >= {1'b0, holdover_pilots});
        end
        SERVO_HOLDOVER: begin
          apply = agree;
          count_miss = !agree;
          count_loss = !agree && {1'b0, miss_run} + 1'b1 >= {1'b0, holdover_pilots};
        end
        default: begin
          apply = agree && !recover_other;
          count_miss = !best_valid;
        end
      endcase
    end
  end

  // Loop state and lock detector
  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      state <= SERVO_IDLE;
      locked <= 1'b0;
      good_run <= '0;
      bad_run <= '0;
      miss_run <= '0;
      prev_good <= 1'b0;
      gear_restart <= 1'b0;
      gear_lock <= 1'b0;
    end else begin
      gear_restart <= take_first || take_handoff;
      gear_lock <= 1'b0;
      if (take_first || take_handoff) begin
        state <= SERVO_PULL_IN;
        locked <= 1'b0;
        good_run <= '0;
        bad_run <= '0;
        miss_run <= '0;
        prev_good <= 1'b0;
      end else if (decide) begin
        case (state)
          SERVO_PULL_IN: begin
            if (best_valid) begin
              good_run <= lock_good ? (good_run == '1 ? good_run : good_run + 1'b1) : '0;
            end
            if (lock_reached) begin
              state <= SERVO_LOCKED;
              locked <= 1'b1;
              gear_lock <= 1'b1;
              bad_run <= '0;
              miss_run <= '0;
            end
          end
          SERVO_LOCKED: begin
            if (best_valid) begin
              bad_run  <= '0;
              miss_run <= '0;
            end else if (region_outlier) begin
              bad_run  <= bad_run + 1'b1;
              miss_run <= '0;
            end else begin
              miss_run  <= miss_run + 1'b1;
              prev_good <= 1'b0;
              state     <= SERVO_HOLDOVER;
            end
            if (count_loss) begin
              locked <= 1'b0;
              good_run <= '0;
              state <= region_outlier ? SERVO_PULL_IN : SERVO_COAST;
              gear_restart <= region_outlier;
            end
          end
          SERVO_HOLDOVER: begin
            prev_good   <= lock_good;
            prev_offset <= best_offset;
            if (agree) begin
              state <= SERVO_LOCKED;
              miss_run <= '0;
              prev_good <= 1'b0;
            end else begin
              miss_run <= miss_run == '1 ? miss_run : miss_run + 1'b1;
            end
            if (count_loss) begin
              locked <= 1'b0;
              state  <= SERVO_COAST;
            end
          end
          default: begin
            prev_good   <= best_valid;
            prev_offset <= best_offset;
            if (recover) begin
              state <= SERVO_PULL_IN;
              gear_restart <= 1'b1;
              good_run <= '0;
              prev_good <= 1'b0;
            end
          end
        endcase

        // A switch keeps the runs and returns HOLDOVER to LOCKED
        if (switch_now) begin
          state <= SERVO_LOCKED;
          prev_good <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || stop || take_first || take_handoff) begin
      prev_other_good <= 1'b0;
    end else if (decide) begin
      prev_other_good <= state == SERVO_COAST && other_found && !recover;
    end
    if (decide) begin
      prev_other_offset <= other_offset;
    end
  end

  assign tick = decide;
  assign lock_gained_pulse = gear_lock;
  assign outlier_step = 2'(active_outside) + drop_count;

  // Counters and pulses, all saturating
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      miss_count <= '0;
      outlier_count <= '0;
      lock_loss_count <= '0;
      lock_lost_pulse <= 1'b0;
    end else begin
      lock_lost_pulse <= count_loss && !stop;
      if (count_miss && miss_count != '1) begin
        miss_count <= miss_count + 1'b1;
      end
      if (count_loss && lock_loss_count != '1) begin
        lock_loss_count <= lock_loss_count + 1'b1;
      end
      if (outlier_step != '0) begin
        outlier_count <= outlier_count > '1 - 32'(outlier_step) ? '1
            : outlier_count + 32'(outlier_step);
      end
    end
  end

  // Update pipeline: products, F and phi, N, E, bundle
  always_ff @(posedge clk) begin
    if (!rst_n || stop || take_handoff || take_first) begin
      stage <= '0;
    end else begin
      stage <= {stage[PIPE_STAGES-2:0], decide};
    end
    if (decide) begin
      error_apply <= apply ? error_now : '0;
      error_measured <= apply;
    end
  end

  // Rebase: the epochs move by the active offset, which then becomes 0. A
  // recovery from COAST onto the other pilot moves them by that pilot's
  // measured error instead, so the pull-in starts on it without a step.
  always_ff @(posedge clk) begin
    if (!rst_n || stop || take_handoff || take_first) begin
      rebase_pending <= 1'b0;
    end else if (decide) begin
      rebase_pending <= rebase || recover_other;
    end else if (stage[PIPE_STAGES-1]) begin
      rebase_pending <= 1'b0;
    end
    if (decide) begin
      rebase_offset <= recover_other ? D_W'(other_error) : offset_active;
    end
  end

  assign rebase_restart = stage[0] && rebase_pending;

  always_ff @(posedge clk) begin
    if (!rst_n || stop || take_handoff || take_first) begin
      rebasing <= 1'b0;
    end else if (stage[PIPE_STAGES-1] && rebase_pending) begin
      rebasing <= 1'b1;
    end else if (loop_phase != PHASE_CATCH) begin
      rebasing <= 1'b0;
    end
  end
  assign n_step = stage[UPDATE_STAGE] ? FIXED_W'(rebase_offset) <<< (FRAC_W - E_FRAC_W)
      : FIXED_W'(freq >> STEP_SHIFT);

  // Kp x e and Ki x e, five stages each
  abq_servo_mul #(
      .A_W   (ERR_W),
      .B_W   (32),
      .SPREAD(1'b1)
  ) u_kp_mul (
      .clk    (clk),
      .a      (error_apply),
      .b      (kp),
      .product(kp_product_late)
  );

  abq_servo_mul #(
      .A_W   (ERR_W),
      .B_W   (32),
      .SPREAD(1'b1)
  ) u_ki_mul (
      .clk    (clk),
      .a      (error_apply),
      .b      (ki),
      .product(ki_product_late)
  );

  assign phi_step  = (ACC_W + 2)'(kp_product_late >>> KP_SHIFT);
  assign freq_step = (ACC_W + 2)'(ki_product_late >>> KI_SHIFT);

  abq_servo_sat #(
      .WIDTH (ACC_W),
      .SIGNED(1'b1)
  ) u_phi_sat (
      .value(phi),
      .step (phi_step),
      .low  (ACC_W'(PHI_LOW)),
      .high (ACC_W'(PHI_HIGH)),
      .next (phi_next)
  );

  abq_servo_sat #(
      .WIDTH (ACC_W),
      .SIGNED(1'b0)
  ) u_freq_sat (
      .value(freq),
      .step (freq_step),
      .low  (freq_low),
      .high (freq_high),
      .next (freq_next)
  );

  always_ff @(posedge clk) begin
    if (take_first || take_handoff) begin
      phi <= '0;
      freq <= {take_first ? pair_period : handoff.period, 32'd0};
      freq_low <= {take_first ? pair_period : handoff.period, 32'd0} - {FREQ_SPAN, 32'd0};
      freq_high <= {take_first ? pair_period : handoff.period, 32'd0} + {FREQ_SPAN, 32'd0};
      n_acc <= take_first ? {pilot_time, 32'd0} : {handoff.epoch, handoff.epoch_frac, 10'd0};
    end else begin
      if (stage[UPDATE_STAGE]) begin
        phi  <= phi_next;
        freq <= freq_next;
      end
      if (stage[UPDATE_STAGE+1] || stage[UPDATE_STAGE] && rebase_pending
          || loop_phase == PHASE_CATCH && settle == '0 && behind) begin
        n_acc <= n_acc + n_step;
      end
    end

    // E = N + phi in three parts, the carries added in the next stage. The
    // top part only takes the sign of phi.
    {e_low_carry, e_low} <= {1'b0, n_acc[E_PART_W-1:0]} + {1'b0, phi[E_PART_W-1:0]};
    {e_mid_carry, e_mid} <= {1'b0, n_acc[E_PART_W+:E_PART_W]} + {1'b0, phi[E_PART_W+:E_PART_W]};
    e_top <= n_acc[FIXED_W-1-:E_TOP_W] + {E_TOP_W{phi[ACC_W-1]}};
    e_full <= {e_top + E_TOP_W'(e_top_carry), e_mid + E_PART_W'(e_low_carry), e_low};

    half <= freq[HALF_LSB+:HALF_W];
    ref_base <= e_full[FRAC_W+:TIME_W] - TIME_W'($signed(offset_used[31:16]));
    ref_begin <= ref_base - TIME_W'(half);
    ref_end <= ref_base + TIME_W'(end_reach);
  end

  // Loop phase
  // After a rebase the epochs catch up with W as after a hand-off, because
  // the moved epoch can lie behind events already mapped
  assign publish_now = stage[PIPE_STAGES-1] && !rebase_pending
      || loop_phase == PHASE_CATCH && settle == '0 && !behind;

  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      loop_phase <= PHASE_IDLE;
      settle <= '0;
      offset_used <= '0;
    end else begin
      if (settle != '0) begin
        settle <= settle - 1'b1;
      end
      if (take_handoff) begin
        loop_phase <= PHASE_CATCH;
        settle <= 3'(SETTLE_CYCLES);
        offset_used <= '0;
      end else if (take_first) begin
        loop_phase <= PHASE_SEARCH;
        settle <= 3'(SETTLE_CYCLES);
        offset_used <= '0;
      end else if (loop_phase == PHASE_CATCH && settle == '0) begin
        settle <= 3'(SETTLE_CYCLES);
        if (!behind) begin
          loop_phase <= PHASE_SEARCH;
        end
      end else if (decide) begin
        loop_phase <= PHASE_UPDATE;
      end else if (stage[PIPE_STAGES-1]) begin
        loop_phase <= rebase_pending ? PHASE_CATCH : PHASE_SEARCH;
        settle <= 3'(SETTLE_CYCLES);
        offset_used <= photon_offset;
      end
    end
  end

  // DCO word of F, or of the working pair for epoch 0
  assign dco_period  = loop_phase == PHASE_IDLE ? pair_period : loop_period;
  assign dco_error   = $signed({1'b0, dco_period}) - $signed({1'b0, PERIOD_NOMINAL});
  assign dco_shifted = dco_error >>> dco_shift;
  always_comb begin
    if (dco_shifted > (PERIOD_W + 1)'(DCO_MAX)) begin
      dco_next = DCO_MAX;
    end else if (dco_shifted < (PERIOD_W + 1)'(DCO_MIN)) begin
      dco_next = DCO_MIN;
    end else begin
      dco_next = DCO_W'(dco_shifted);
    end
  end

  // Bundles
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch.publish <= 1'b0;
      epoch.restart <= 1'b0;
      dco_word <= '0;
      dco_strobe <= 1'b0;
      pilot_index <= '0;
      epoch_count <= '0;
    end else begin
      if (!stop && (take_first || publish_now && !take_handoff)) begin
        epoch_count <= epoch_count + 1'b1;
      end
      epoch.publish <= !stop && (take_first || publish_now && !take_handoff);
      epoch.restart <= restart || take_handoff || rebase_restart;
      dco_strobe <= !stop && (take_first || publish_now && !take_handoff);
      if (take_first || take_handoff || rebase_restart) begin
        pilot_index <= PILOT_INDEX_W'(take_first);
      end else if (publish_now) begin
        pilot_index <= pilot_index + 1'b1;
      end
      if (!stop && (take_first || publish_now && !take_handoff)) begin
        dco_word <= dco_next;
      end
    end
    if (take_first || publish_now) begin
      epoch.bundle.epoch <= take_first ? pilot_time : e_full[FRAC_W+:TIME_W];
      epoch.bundle.epoch_frac <= take_first ? '0 : e_full[FRAC_W-1-:EPOCH_FRAC_W];
      epoch.bundle.pilot_index <= take_first ? '0 : pilot_index;
      epoch.bundle.period <= pair_period;
      epoch.bundle.recip <= pair_recip;
      epoch.bundle.state <= take_first ? SERVO_PULL_IN : state;
      epoch.bundle.locked <= locked && !take_first;
      epoch.bundle.phase_error <= take_first || !error_measured ? '0
          : PHASE_ERR_W'(error_last >>> E_FRAC_W);
      epoch.bundle.dco_word <= dco_next;
      epoch.bundle.pilot_b <= active;
    end
  end

  // Status: last measured phase error in fs, frequency offset in ppb
  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      error_last <= '0;
    end else if (stage[0] && error_measured) begin
      error_last <= error_apply;
    end
  end

  abq_servo_status #(
      .ERR_W(ERR_W)
  ) u_status (
      .clk        (clk),
      .error_last (error_last),
      .slot_period(slot_period),
      .freq       (freq),
      .pair_recip (pair_recip),
      .phase_fs   (phase_fs),
      .freq_ppb   (freq_ppb)
  );

endmodule
