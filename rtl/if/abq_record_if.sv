// Record words on two lanes, earlier word on lane 0, with what sifting and
// the decoy counters need of each detection, the settings of the records'
// frame and the run state, all in step with the records
//
// run is RUN as the slot map applied it: it rises before the first record
// of a run and falls in the cycle after the last one, and every stage on
// the record path delays it exactly as it delays the records. restart and
// reconfig come with a frame start: restart marks the first frame start
// after an epoch restart, and reconfig marks a frame start whose commit
// took a write to a shadowed register that shapes the records or the
// sifted stream. reconfig also pulses alone, with no frame start, when
// such a write is taken at once while RUN = 0. slot_class is the decoy
// class of each lane's slot, 0 ahead of the decoy counters.
interface abq_record_if;
  import abq_pkg::*;

  logic [LANES-1:0] valid;
  record_t [LANES-1:0] word;
  logic [LANES-1:0][SLOT_W-1:0] mapped_slot;
  logic [LANES-1:0] covered;
  logic [LANES-1:0][DECOY_CLASS_W-1:0] slot_class;
  logic frame_start;
  logic restart;
  logic reconfig;
  logic run;
  sift_cfg_t sift_cfg;
  decoy_cfg_t decoy_cfg;

  modport slot(
      output valid,
      output word,
      output mapped_slot,
      output covered,
      output slot_class,
      output frame_start,
      output restart,
      output reconfig,
      output run,
      output sift_cfg,
      output decoy_cfg
  );
  modport sink(
      input valid,
      input word,
      input mapped_slot,
      input covered,
      input slot_class,
      input frame_start,
      input restart,
      input reconfig,
      input run,
      input sift_cfg,
      input decoy_cfg
  );
endinterface
