// Time base checks
module abq_timebase_chk (
    input logic clk,
    input logic rst_n,
    input logic run,
    input logic [abq_pkg::NUM_INPUTS-1:0] ch_en,
    input abq_pkg::coarse_t preload,
    input logic preload_load,
    input logic preload_refused,
    input abq_pkg::coarse_t count
);
  import abq_pkg::*;

  logic load_allowed;

  assign load_allowed = !run && (ch_en == '0);

  a_reset_count :
  assert property (@(posedge clk) !rst_n |=> (count == '0) && !preload_refused);

  a_count_step :
  assert property (@(posedge clk) rst_n && !(preload_load && load_allowed) |=> count == $past(
      count
  ) + 1'b1);

  a_count_load :
  assert property (@(posedge clk) rst_n && preload_load && load_allowed |=> count == $past(
      preload
  ));

  a_refused_pulse :
  assert property (@(posedge clk) rst_n && preload_load && !load_allowed |=> preload_refused);

  a_refused_cause :
  assert property (@(posedge clk) disable iff (!rst_n) preload_refused |-> $past(
      rst_n && preload_load && !load_allowed
  ));

endmodule

bind abq_timebase abq_timebase_chk u_timebase_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .run            (ctl.run),
    .ch_en          (ctl.ch_en),
    .preload        (ctl.preload),
    .preload_load   (ctl.preload_load),
    .preload_refused(ctl.preload_refused),
    .count          (count)
);
