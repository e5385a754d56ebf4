// Two merged lanes in time order with the stream watermark
interface abq_lane_if;
  import abq_pkg::*;

  logic [LANES-1:0] valid;
  lane_event_t [LANES-1:0] lane;
  time_t watermark;
  logic ready;

  modport merge(output valid, output lane, output watermark, input ready);
  modport slot(input valid, input lane, input watermark, output ready);
  modport monitor(input valid, input lane, input watermark, input ready);
endinterface
