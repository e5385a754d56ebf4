// Record words out of the slot map, earlier word on lane 0
interface abq_record_if;
  import abq_pkg::*;

  logic [LANES-1:0] valid;
  record_t [LANES-1:0] word;
  logic [LANES-1:0][SLOT_W-1:0] mapped_slot;
  logic frame_start;

  modport slot(output valid, output word, output mapped_slot, output frame_start);
  modport sink(input valid, input word, input mapped_slot, input frame_start);
endinterface
