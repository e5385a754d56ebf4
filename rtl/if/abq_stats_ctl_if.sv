// Registers of the stats unit
interface abq_stats_ctl_if;
  import abq_pkg::*;

  logic snapshot;
  logic snapshot_pulse;
  logic take;
  logic [NUM_DATA_INPUTS-1:0][31:0] count;
  logic [NUM_DATA_INPUTS-1:0][31:0] gated;
  logic [NUM_PILOTS-1:0][31:0] pilots;
  logic [31:0] slips;
  logic [31:0] lock_losses;
  logic [31:0] hist_drops;
  logic hist_drop_pulse;
  logic resid_request;
  logic [DATA_INPUT_W-1:0] resid_input;
  logic [7:0] resid_bin;
  logic resid_ack;
  logic [31:0] resid_rdata;

  modport csr(
      output snapshot,
      input snapshot_pulse,
      input count,
      input gated,
      input pilots,
      input slips,
      input lock_losses,
      input hist_drops,
      input hist_drop_pulse,
      output resid_request,
      output resid_input,
      output resid_bin,
      input resid_ack,
      input resid_rdata
  );
  modport stats(
      input snapshot,
      output snapshot_pulse,
      output take,
      output count,
      output gated,
      output pilots,
      output slips,
      output lock_losses,
      output hist_drops,
      output hist_drop_pulse,
      input resid_request,
      input resid_input,
      input resid_bin,
      output resid_ack,
      output resid_rdata
  );

  // Gate generator and sifting counts join the snapshot; take is high in the
  // cycle after the take cycle, so that no path runs through the stats unit
  modport gate(input take);
  modport sift(input take);
endinterface
