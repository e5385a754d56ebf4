// Standby detector. While it runs, the first event of the other pilot seeds
// its offset D = t + A - E from the newest epoch E not after it. From the second decision
// after the seed, each decision measures the other pilot as the loop
// measures the active one, m = t + A - E - D, and moves D by m >>> s, with s
// growing with the log of the measurement count up to AVG_LOG2. QUALIFY_N
// measurements qualify the standby and SWITCH_MISSES misses in a row return
// it to ABSENT.
module abq_servo_standby #(
    parameter int unsigned ERR_W = 38
) (
    input logic clk,
    input logic rst_n,

    abq_lane_if.monitor lanes,

    input logic        [abq_pkg::LANES-1:0] pilot_other,
    input logic                             run,
    input logic                             clear,
    input logic                             release_standby,
    input logic                             decide,
    input logic                             lose_lock,
    input logic                             found,
    input logic signed [         ERR_W-1:0] error,
    input logic        [               1:0] drops,

    input logic signed    [abq_pkg::PILOT_OFFSET_W+1:0] offset,
    input logic signed    [                       31:0] photon_offset,
    input logic           [abq_pkg::PILOT_OFFSET_W+1:0] pilot_period,
    input logic                                         publish,
    input abq_pkg::time_t                               epoch,
    input logic           [                       15:0] epoch_frac,

    input logic [abq_pkg::QUALIFY_N_W-1:0] qualify_n,
    input logic [abq_pkg::AVG_LOG2_W-1:0] avg_log2,
    input logic [abq_pkg::SWITCH_MISSES_W-1:0] switch_misses,

    output abq_pkg::standby_state_e                               state,
    output logic                                                  open,
    output logic                                                  measure,
    output logic                                                  seed,
    output logic                                                  hold,
    output logic                                                  qualified,
    output logic                                                  seed_write,
    output logic                                                  mean_write,
    output logic signed             [abq_pkg::PILOT_OFFSET_W+1:0] write_value,
    output logic                    [                       31:0] miss_count
);
  import abq_pkg::*;

  localparam int unsigned D_W = PILOT_OFFSET_W + 2;
  localparam int unsigned AVG_W = 40;
  localparam int unsigned D_FRAC_W = 16;
  localparam int unsigned LOG_W = 5;
  localparam int unsigned FIXED_W = TIME_W + D_FRAC_W;

  typedef logic signed [AVG_W-1:0] average_t;

  // Wrap by one pilot period into [-T/2, T/2)
  function automatic average_t wrap(input average_t value, input logic [D_W-1:0] period);
    average_t full;
    average_t half_high;
    full = AVG_W'(period);
    half_high = AVG_W'(period >> 1);
    if (value >= half_high) begin
      return value - full;
    end
    if (value < -half_high) begin
      return value + full;
    end
    return value;
  endfunction

  // Settings in effect
  logic [AVG_LOG2_W-1:0] avg_in_effect;
  logic [QUALIFY_N_W:0] qualify_in_effect;
  logic [SWITCH_MISSES_W-1:0] misses_in_effect;

  always_ff @(posedge clk) begin
    avg_in_effect <= avg_log2 == '0 ? AVG_LOG2_W'(1)
        : avg_log2 > AVG_LOG2_W'(AVG_LOG2_MAX) ? AVG_LOG2_W'(AVG_LOG2_MAX) : avg_log2;
    qualify_in_effect <= {1'b0, qualify_n} < (QUALIFY_N_W + 1)'(1) << avg_in_effect
        ? (QUALIFY_N_W + 1)'(1) << avg_in_effect : {1'b0, qualify_n};
    misses_in_effect <= switch_misses < SWITCH_MISSES_W'(SWITCH_MISSES_FLOOR)
        ? SWITCH_MISSES_W'(SWITCH_MISSES_FLOOR) : switch_misses;
  end

  // Seed from the first event in ABSENT
  logic [LANES-1:0] seen;
  logic [2:0] seed_pipe;
  time_t seed_time;
  logic [FIXED_W-1:0] newest;
  logic [FIXED_W-1:0] older;
  average_t from_newest;
  average_t from_older;
  average_t seed_value;

  assign seen = pilot_other & {LANES{run && state == STANDBY_ABSENT && !clear && !release_standby}};
  assign seed = |seen;
  assign open = run && state != STANDBY_ABSENT;

  always_ff @(posedge clk) begin
    if (publish) begin
      newest <= {epoch, epoch_frac};
      older  <= newest;
    end
    if (seed) begin
      seed_time <= seen[0] ? lanes.lane[0].time_stamp : lanes.lane[1].time_stamp;
    end
    from_newest <= AVG_W'({seed_time, D_FRAC_W'(0)} - newest) + AVG_W'(photon_offset);
    from_older  <= AVG_W'({seed_time, D_FRAC_W'(0)} - older) + AVG_W'(photon_offset);
    seed_value  <= from_newest[AVG_W-1] ? from_older : from_newest;
  end

  // The first decision after a seed goes ahead without the standby, so a
  // seed never delays an epoch while its offset reaches the detector
  always_ff @(posedge clk) begin
    if (!rst_n || clear || !run) begin
      seed_pipe <= '0;
      seed_write <= 1'b0;
      hold <= 1'b0;
    end else begin
      seed_pipe  <= {seed_pipe[1:0], seed};
      seed_write <= seed_pipe[2];
      if (seed) begin
        hold <= 1'b1;
      end else if (decide) begin
        hold <= 1'b0;
      end
    end
  end

  // Measurements and misses
  logic [QUALIFY_N_W-1:0] measured;
  logic [QUALIFY_N_W:0] next_count;
  logic [SWITCH_MISSES_W-1:0] miss_run;
  logic qualify_ready;
  logic absent_ready;
  logic judged;
  logic [LOG_W-1:0] gain_shift;
  logic [LOG_W-1:0] count_log;
  logic signed [ERR_W-1:0] error_taken;
  logic signed [D_W-1:0] offset_taken;
  logic [2:0] mean_stage;
  average_t step;
  average_t sum;
  logic [1:0] miss_step;

  assign next_count = {1'b0, measured} + 1'b1;
  assign measure = open && !hold;
  assign judged = decide && measure && !lose_lock;

  always_comb begin
    count_log = '0;
    for (int bit_index = 0; bit_index <= QUALIFY_N_W; bit_index++) begin
      if (next_count[bit_index]) begin
        count_log = LOG_W'(bit_index);
      end
    end
  end

  always_ff @(posedge clk) begin
    gain_shift <= count_log + 1'b1 < LOG_W'(avg_in_effect) ? count_log + 1'b1 : LOG_W'(avg_in_effect);
    qualify_ready <= next_count >= qualify_in_effect;
    absent_ready <= {1'b0, miss_run} + 1'b1 >= {1'b0, misses_in_effect};
  end

  // QUALIFIED after this decision's measurement, for the switch
  assign qualified = judged && (state == STANDBY_QUALIFIED && (found || !absent_ready)
      || state == STANDBY_SEEDING && found && qualify_ready);

  always_ff @(posedge clk) begin
    if (!rst_n || clear || release_standby || !run) begin
      state <= STANDBY_ABSENT;
      measured <= '0;
      miss_run <= '0;
    end else if (seed) begin
      state <= STANDBY_SEEDING;
      measured <= '0;
      miss_run <= '0;
    end else if (judged) begin
      if (found) begin
        miss_run <= '0;
        if (measured != '1) begin
          measured <= measured + 1'b1;
        end
        if (state == STANDBY_SEEDING && qualify_ready) begin
          state <= STANDBY_QUALIFIED;
        end
      end else begin
        miss_run <= miss_run == '1 ? miss_run : miss_run + 1'b1;
        if (absent_ready) begin
          state <= STANDBY_ABSENT;
        end
      end
    end
  end

  // D += m >>> s over three stages, then wrapped
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      mean_stage <= '0;
    end else begin
      mean_stage <= {mean_stage[1:0], judged && found};
    end
    if (judged && found) begin
      error_taken  <= error;
      offset_taken <= offset;
    end
    step <= AVG_W'(error_taken >>> gain_shift);
    sum  <= AVG_W'(offset_taken) + step;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      mean_write <= 1'b0;
    end else begin
      mean_write <= mean_stage[2];
    end
    write_value <= D_W'(wrap(seed_pipe[2] ? seed_value : sum, pilot_period));
  end

  // Standby misses: no event in the window, or a full queue
  assign miss_step = 2'(judged && !found) + drops;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      miss_count <= '0;
    end else if (miss_step != '0) begin
      miss_count <= miss_count > '1 - 32'(miss_step) ? '1 : miss_count + 32'(miss_step);
    end
  end

endmodule
