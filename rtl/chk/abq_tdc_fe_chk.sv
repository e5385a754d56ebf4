// Front-end checks: two-cycle floor, fixed latency and what a hit carries
module abq_tdc_fe_chk #(
    parameter int unsigned LATENCY = 4,
    parameter int unsigned TAKE_STAGE = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [abq_pkg::TAPS-1:0] therm,
    input logic hit,
    input abq_pkg::coarse_t count,
    input logic enable,
    input logic tables_ready,
    input logic hit_valid,
    input logic [abq_pkg::CODE_W-1:0] hit_code,
    input abq_pkg::coarse_t hit_coarse
);
  import abq_pkg::*;

  // Properties that look back start one cycle after a reset, and those that
  // look back over the pipeline once it has run since the reset
  logic out_of_reset;
  logic pipeline_out_of_reset;

  abq_chk_reset u_reset (
      .clk         (clk),
      .rst_n       (rst_n),
      .out_of_reset(out_of_reset)
  );

  abq_chk_reset #(
      .CYCLES(LATENCY)
  ) u_pipeline_reset (
      .clk         (clk),
      .rst_n       (rst_n),
      .out_of_reset(pipeline_out_of_reset)
  );

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !hit_valid);

  a_floor :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset && hit_valid |=> !hit_valid);

  a_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) pipeline_out_of_reset && hit_valid |-> $past(
      hit, LATENCY
  ));

  a_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) pipeline_out_of_reset && hit_valid |-> $past(
      enable && tables_ready, LATENCY - TAKE_STAGE
  ));

  a_coarse :
  assert property (@(posedge clk) disable iff (!rst_n)
      pipeline_out_of_reset && hit_valid |-> hit_coarse == $past(
      count, LATENCY
  ));

  a_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      pipeline_out_of_reset && hit_valid |-> hit_code == CODE_W'($countones(
      $past(therm, LATENCY)
  )));

endmodule

bind abq_tdc_fe abq_tdc_fe_chk u_tdc_fe_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .therm       (therm),
    .hit         (hit),
    .count       (count),
    .enable      (enable),
    .tables_ready(tables_ready),
    .hit_valid   (hit_valid),
    .hit_code    (hit_code),
    .hit_coarse  (hit_coarse)
);
