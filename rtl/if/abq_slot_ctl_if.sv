// Registers of the slot map: written values and status. config_write and
// decoy_write pulse in the first cycle in which a taken write with a byte
// strobe shows its value: config_write for FRAME_CFG, GATE_CFG, AP_WINDOW
// and the SIFT settings, decoy_write for DECOY_CTRL and DECOY_CFG.
interface abq_slot_ctl_if;
  import abq_pkg::*;

  logic run;
  logic [PILOT_INDEX_W-1:0] len_pilots_m1;
  logic [MARKER_LEN_W-1:0] marker_len;
  logic [PHASE_W-1:0] gate_start;
  logic [PHASE_W-1:0] gate_end;
  logic [GAP_W-1:0] ap_window;
  sift_cfg_t sift;
  logic config_write;
  decoy_cfg_t decoy;
  logic decoy_write;
  logic offset_arm;
  logic [SLOT_W-1:0] offset;
  logic [FRAME_W-1:0] frame_number;
  logic [SLOT_W-1:0] offset_active;
  logic offset_pending;

  modport csr(
      output run,
      output len_pilots_m1,
      output marker_len,
      output gate_start,
      output gate_end,
      output ap_window,
      output sift,
      output config_write,
      output decoy,
      output decoy_write,
      output offset_arm,
      output offset,
      input frame_number,
      input offset_active,
      input offset_pending
  );
  modport slot(
      input run,
      input len_pilots_m1,
      input marker_len,
      input gate_start,
      input gate_end,
      input ap_window,
      input sift,
      input config_write,
      input decoy,
      input decoy_write,
      input offset_arm,
      input offset,
      output frame_number,
      output offset_active,
      output offset_pending
  );
endinterface
