// Frame offsets, frame sync to slot map
interface abq_offset_if;
  import abq_pkg::*;

  logic arm;
  logic [SLOT_W-1:0] offset;
  logic applied;
  logic [SLOT_W-1:0] offset_active;

  modport fsync(output arm, output offset, input applied, input offset_active);
  modport slot(input arm, input offset, output applied, output offset_active);
endinterface
