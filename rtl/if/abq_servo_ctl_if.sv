// Registers of the acquisition and the servo
interface abq_servo_ctl_if;
  import abq_pkg::*;

  // Acquisition
  logic [7:0] span_ppm;
  logic [7:0] dwell_us;
  logic acq_start;
  logic acq_abort;
  logic [7:0] acq_ratio;
  logic [15:0] acq_min_peak;
  logic signed [15:0][7:0] acq_template;
  logic acq_busy;
  logic acq_done;
  logic acq_fail;
  logic [2:0] acq_pass;
  logic acq_done_pulse;
  logic acq_fail_pulse;
  logic signed [31:0] acq_freq_ppb;
  logic [31:0] acq_phase;

  // Servo
  logic [15:0] bw_hz;
  logic [15:0] holdover_pilots;
  logic closed_loop;
  logic restart;
  logic [4:0] dco_shift;
  logic [PERIOD_W-1:0] period;
  logic [7:0] lock_n;
  logic [7:0] settle_limit;
  logic [15:0] lock_win;
  logic [15:0] photon_count;
  logic [7:0] photon_shift;
  servo_state_e state;
  logic locked;
  logic signed [31:0] freq_ppb;
  logic signed [31:0] phase_fs;
  logic signed [DCO_W-1:0] dco_word;
  logic [31:0] miss_count;
  logic [31:0] outlier_count;
  logic [31:0] lock_loss_count;
  logic [31:0] epoch_count;
  logic lock_gained_pulse;
  logic lock_lost_pulse;

  // Second pilot. SELECT as the register holds it; the servo reports the
  // active pilot with a pulse whenever it changes, and the register file
  // then loads it into SELECT.
  logic pilot_select;
  logic protect;
  logic auto_switch;
  logic switch_request;
  logic [SWITCH_MISSES_W-1:0] switch_misses;
  logic [QUALIFY_N_W-1:0] qualify_n;
  logic [AVG_LOG2_W-1:0] avg_log2;
  logic pilot_active;
  logic pilot_active_load;
  standby_state_e standby_state;
  logic switch_pulse;
  logic switch_refused_pulse;
  logic [31:0] switch_count;
  logic [31:0] standby_miss_count;
  logic signed [PILOT_OFFSET_W-1:0] offset_a;
  logic signed [PILOT_OFFSET_W-1:0] offset_b;

  modport csr(
      output span_ppm,
      output dwell_us,
      output acq_start,
      output acq_abort,
      output acq_ratio,
      output acq_min_peak,
      output acq_template,
      input acq_busy,
      input acq_done,
      input acq_fail,
      input acq_pass,
      input acq_done_pulse,
      input acq_fail_pulse,
      input acq_freq_ppb,
      input acq_phase,
      output bw_hz,
      output holdover_pilots,
      output closed_loop,
      output restart,
      output dco_shift,
      output period,
      output lock_n,
      output settle_limit,
      output lock_win,
      output photon_count,
      output photon_shift,
      input state,
      input locked,
      input freq_ppb,
      input phase_fs,
      input dco_word,
      input miss_count,
      input outlier_count,
      input lock_loss_count,
      input epoch_count,
      input lock_gained_pulse,
      input lock_lost_pulse,
      output pilot_select,
      output protect,
      output auto_switch,
      output switch_request,
      output switch_misses,
      output qualify_n,
      output avg_log2,
      input pilot_active,
      input pilot_active_load,
      input standby_state,
      input switch_pulse,
      input switch_refused_pulse,
      input switch_count,
      input standby_miss_count,
      input offset_a,
      input offset_b
  );
  modport acq(
      input span_ppm,
      input dwell_us,
      input acq_start,
      input acq_abort,
      input acq_ratio,
      input acq_min_peak,
      input acq_template,
      output acq_busy,
      output acq_done,
      output acq_fail,
      output acq_pass,
      output acq_done_pulse,
      output acq_fail_pulse,
      output acq_freq_ppb,
      output acq_phase,
      input pilot_select
  );
  modport servo(
      input bw_hz,
      input holdover_pilots,
      input closed_loop,
      input restart,
      input dco_shift,
      input period,
      input lock_n,
      input settle_limit,
      input lock_win,
      input photon_count,
      input photon_shift,
      output state,
      output locked,
      output freq_ppb,
      output phase_fs,
      output dco_word,
      output miss_count,
      output outlier_count,
      output lock_loss_count,
      output epoch_count,
      output lock_gained_pulse,
      output lock_lost_pulse,
      input pilot_select,
      input protect,
      input auto_switch,
      input switch_request,
      input switch_misses,
      input qualify_n,
      input avg_log2,
      output pilot_active,
      output pilot_active_load,
      output standby_state,
      output switch_pulse,
      output switch_refused_pulse,
      output switch_count,
      output standby_miss_count,
      output offset_a,
      output offset_b
  );
endinterface
