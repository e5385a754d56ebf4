// Acquisition result handed to the servo
interface abq_acq_handoff_if;
  import abq_pkg::*;

  logic valid;
  time_t epoch;
  logic [EPOCH_FRAC_W-1:0] epoch_frac;
  logic [PERIOD_W-1:0] period;
  logic pilot_b;

  modport acq(output valid, output epoch, output epoch_frac, output period, output pilot_b);
  modport servo(input valid, input epoch, input epoch_frac, input period, input pilot_b);
endinterface
