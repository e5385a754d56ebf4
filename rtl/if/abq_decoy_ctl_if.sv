// Registers of the decoy counters: table window, held result, release and
// status. A table access is held by the register file until ack, and
// refused there while ENABLE as written is set or a counted frame is open.
interface abq_decoy_ctl_if;
  import abq_pkg::*;

  logic table_request;
  logic table_write;
  logic [DECOY_WORD_ADDR_W-1:0] table_addr;
  logic [APB_DATA_W-1:0] table_wdata;
  logic table_ack;
  logic [APB_DATA_W-1:0] table_rdata;
  logic release_result;
  logic frame_open;
  logic busy;
  logic result_held;
  logic window_open;
  logic [DECOY_COUNTERS-1:0][DECOY_COUNTER_W-1:0] result_counts;
  logic [31:0] result_frames;
  logic [FRAME_W-1:0] result_first;
  logic [31:0] overrun;
  logic done_pulse;
  logic overrun_pulse;

  modport csr(
      output table_request,
      output table_write,
      output table_addr,
      output table_wdata,
      output release_result,
      input table_ack,
      input table_rdata,
      input frame_open,
      input busy,
      input result_held,
      input window_open,
      input result_counts,
      input result_frames,
      input result_first,
      input overrun,
      input done_pulse,
      input overrun_pulse
  );
  modport decoy(
      input table_request,
      input table_write,
      input table_addr,
      input table_wdata,
      input release_result,
      output table_ack,
      output table_rdata,
      output frame_open,
      output busy,
      output result_held,
      output window_open,
      output result_counts,
      output result_frames,
      output result_first,
      output overrun,
      output done_pulse,
      output overrun_pulse
  );
endinterface
