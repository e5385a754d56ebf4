// Gate generator registers, counts and status
interface abq_gate_ctl_if;
  import abq_pkg::*;

  // Settings, as written
  logic enable;
  logic [GATE_PITCH_W-1:0] pitch_log2;
  logic [GATE_OFFSET_W-1:0] offset;
  logic [NUM_DATA_INPUTS-1:0] mask;
  logic [GATE_HOLDOFF_W-1:0] holdoff;
  logic [GATE_GAP_W-1:0] min_gap;
  logic signed [NUM_DATA_INPUTS-1:0][GATE_DELAY_W-1:0] delay;
  logic [NUM_DATA_INPUTS-1:0][GATE_WIDTH_W-1:0] width;

  // Status
  logic running;
  logic waiting;
  logic late_pulse;

  // Counts of the last snapshot's interval
  logic [NUM_DATA_INPUTS-1:0][GATE_COUNT_W-1:0] gates;
  logic [NUM_DATA_INPUTS-1:0][GATE_COUNT_W-1:0] held;
  logic [NUM_DATA_INPUTS-1:0][GATE_COUNT_W-1:0] late;
  logic [NUM_DATA_INPUTS-1:0][GATE_COUNT_W-1:0] skipped;

  modport csr(
      output enable,
      output pitch_log2,
      output offset,
      output mask,
      output holdoff,
      output min_gap,
      output delay,
      output width,
      input running,
      input waiting,
      input late_pulse,
      input gates,
      input held,
      input late,
      input skipped
  );
  modport gate(
      input enable,
      input pitch_log2,
      input offset,
      input mask,
      input holdoff,
      input min_gap,
      input delay,
      input width,
      output running,
      output waiting,
      output late_pulse,
      output gates,
      output held,
      output late,
      output skipped
  );
endinterface
