// One input's raw hit, front end to calibration
interface abq_raw_event_if;
  import abq_pkg::*;

  logic valid;
  raw_event_t hit;
  logic tables_ready;

  modport fe(output valid, output hit, input tables_ready);
  modport cal(input valid, input hit, output tables_ready);
  modport monitor(input valid, input hit, input tables_ready);
endinterface
