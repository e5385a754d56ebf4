// Registers of the front ends, time base and calibration
interface abq_tdc_ctl_if;
  import abq_pkg::*;

  // Front ends and time base
  logic run;
  logic [NUM_INPUTS-1:0] ch_en;
  coarse_t preload;
  logic preload_load;
  logic preload_refused;
  coarse_t count;

  // Lookup and dead time
  logic signed [NUM_INPUTS-1:0][SKEW_W-1:0] skew;
  logic [DEAD_TIME_W-1:0] dead_time;
  logic [NUM_INPUTS-1:0] dead_time_drop;

  // Events in flight as of the cycle before, from a register of the calibration
  logic [NUM_INPUTS-1:0] input_busy;

  // Calibration run and tables
  logic cal_start;
  logic cal_swap;
  logic cal_auto_swap;
  logic cal_bg_enable;
  logic [NUM_INPUTS-1:0] cal_mask;
  logic [4:0] cal_hits_log2;
  logic cal_done;
  logic cal_busy;
  logic cal_done_pulse;
  logic tables_ready;
  logic [NUM_INPUTS-1:0] active_bank;
  logic [NUM_INPUTS-1:0][CODE_W-1:0] span_taps;

  // Table window
  logic table_request;
  logic table_write;
  logic [INPUT_W-1:0] table_input;
  logic table_bank;
  logic [TABLE_ADDR_W-1:0] table_addr;
  logic [TABLE_W-1:0] table_wdata;
  logic table_ack;
  logic table_error;
  logic [TABLE_W-1:0] table_rdata;

  modport csr(
      output run,
      output ch_en,
      output preload,
      output preload_load,
      input preload_refused,
      input count,
      output skew,
      output dead_time,
      input dead_time_drop,
      input input_busy,
      output cal_start,
      output cal_swap,
      output cal_auto_swap,
      output cal_bg_enable,
      output cal_mask,
      output cal_hits_log2,
      input cal_done,
      input cal_busy,
      input cal_done_pulse,
      input tables_ready,
      input active_bank,
      input span_taps,
      output table_request,
      output table_write,
      output table_input,
      output table_bank,
      output table_addr,
      output table_wdata,
      input table_ack,
      input table_error,
      input table_rdata
  );
  modport fe(input ch_en);
  modport timebase(
      input run,
      input ch_en,
      input preload,
      input preload_load,
      output preload_refused,
      output count
  );
  modport cal(
      input ch_en,
      input skew,
      input dead_time,
      output dead_time_drop,
      output input_busy,
      input cal_start,
      input cal_swap,
      input cal_auto_swap,
      input cal_bg_enable,
      input cal_mask,
      input cal_hits_log2,
      output cal_done,
      output cal_busy,
      output cal_done_pulse,
      output tables_ready,
      output active_bank,
      output span_taps,
      input table_request,
      input table_write,
      input table_input,
      input table_bank,
      input table_addr,
      input table_wdata,
      output table_ack,
      output table_error,
      output table_rdata
  );
endinterface
