// Acquisition result handed to the servo
interface abq_acq_handoff_if;
  import abq_pkg::*;

  logic valid;
  time_t epoch;
  logic [EPOCH_FRAC_W-1:0] epoch_frac;
  logic [PERIOD_W-1:0] period;

  modport acq(output valid, output epoch, output epoch_frac, output period);
  modport servo(input valid, input epoch, input epoch_frac, input period);
endinterface
