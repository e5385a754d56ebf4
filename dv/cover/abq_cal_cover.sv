// Cover points of calibration runs and table swaps
module abq_cal_cover
  import abq_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  start,
    input logic                  swap,
    input logic                  busy,
    input logic                  background_go,
    input logic                  background_active,
    input logic [NUM_INPUTS-1:0] building,
    input logic                  swap_now,
    input logic                  auto_request
);

  typedef enum logic [1:0] {
    PHASE_IDLE,
    PHASE_RUN,
    PHASE_BUILD
  } phase_e;

  typedef enum logic [1:0] {
    APPLIED_AT_ONCE,
    APPLIED_AFTER_BUILD,
    APPLIED_AUTO
  } applied_e;

  // SWAP as written, by what the calibration was doing at the time
  covergroup swap_cg with function sample (phase_e phase);
    cp_phase: coverpoint phase {
      bins idle = {PHASE_IDLE};
      bins during_run = {PHASE_RUN};
      bins during_build = {PHASE_BUILD};
    }
  endgroup

  // Swaps as the tables see them
  covergroup applied_cg with function sample (applied_e how);
    cp_how: coverpoint how {
      bins at_once = {APPLIED_AT_ONCE};
      bins after_build = {APPLIED_AFTER_BUILD};
      bins auto = {APPLIED_AUTO};
    }
  endgroup

  // Runs started by START and background passes
  typedef enum logic [1:0] {
    RUN_FROM_IDLE,
    RUN_RESTART,
    RUN_OVER_BACKGROUND,
    RUN_BACKGROUND
  } run_e;

  covergroup run_cg with function sample (run_e kind);
    cp_kind: coverpoint kind {
      bins from_idle = {RUN_FROM_IDLE};
      bins restart = {RUN_RESTART};
      bins over_background = {RUN_OVER_BACKGROUND};
      bins background = {RUN_BACKGROUND};
    }
  endgroup

  swap_cg swaps = new();
  applied_cg applied = new();
  run_cg runs = new();

  phase_e phase;

  assign phase = |building ? PHASE_BUILD : busy ? PHASE_RUN : PHASE_IDLE;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (swap) swaps.sample(phase);

      if (swap_now) begin
        if (auto_request) applied.sample(APPLIED_AUTO);
        else if (swap) applied.sample(APPLIED_AT_ONCE);
        else applied.sample(APPLIED_AFTER_BUILD);
      end

      if (start) begin
        if (busy) runs.sample(RUN_RESTART);
        else if (background_active) runs.sample(RUN_OVER_BACKGROUND);
        else runs.sample(RUN_FROM_IDLE);
      end
      if (background_go) runs.sample(RUN_BACKGROUND);
    end
  end

endmodule

bind abq_tdc_cal abq_cal_cover u_cal_cover (
    .clk              (clk),
    .rst_n            (rst_n),
    .start            (ctl.cal_start),
    .swap             (ctl.cal_swap),
    .busy             (ctl.cal_busy),
    .background_go    (u_build_ctl.background_go),
    .background_active(u_build_ctl.background_active),
    .building         (building),
    .swap_now         (swap_now),
    .auto_request     (u_build_ctl.auto_request)
);
