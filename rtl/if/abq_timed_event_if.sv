// Timed events of all inputs, calibration to merge
interface abq_timed_event_if;
  import abq_pkg::*;

  logic [NUM_INPUTS-1:0] valid;
  timed_event_t [NUM_INPUTS-1:0] timed;
  coarse_t capture_coarse;

  modport cal(output valid, output timed, output capture_coarse);
  modport merge(input valid, input timed, input capture_coarse);
  modport monitor(input valid, input timed, input capture_coarse);
endinterface
