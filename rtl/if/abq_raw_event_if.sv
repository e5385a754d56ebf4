// One input's raw hit, front end to calibration
interface abq_raw_event_if;
  import abq_pkg::*;

  logic valid;
  raw_event_t hit;
  logic tables_ready;
  logic busy;

  modport fe(output valid, output hit, input tables_ready, output busy);
  modport cal(input valid, input hit, output tables_ready, input busy);
  modport monitor(input valid, input hit, input tables_ready, input busy);
endinterface
