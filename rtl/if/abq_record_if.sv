// Record words on two lanes, earlier word on lane 0, with what sifting
// needs of each detection and the sifting settings of the records' frame
interface abq_record_if;
  import abq_pkg::*;

  logic [LANES-1:0] valid;
  record_t [LANES-1:0] word;
  logic [LANES-1:0][SLOT_W-1:0] mapped_slot;
  logic [LANES-1:0] covered;
  logic frame_start;
  sift_cfg_t sift_cfg;

  modport slot(
      output valid,
      output word,
      output mapped_slot,
      output covered,
      output frame_start,
      output sift_cfg
  );
  modport sink(
      input valid,
      input word,
      input mapped_slot,
      input covered,
      input frame_start,
      input sift_cfg
  );
endinterface
