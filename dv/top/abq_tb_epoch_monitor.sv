// Epoch monitor for the gate model: logs every publish and restart on the epoch interface
module abq_tb_epoch_monitor
  import abq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic publish,
    input logic restart,
    input epoch_bundle_t bundle
);
  longint publishes = 0;

  always @(negedge clk) begin
    if (rst_n === 1'b1) begin
      if (restart === 1'b1) begin
        abq_tb_pkg::gate_log($sformatf("restart %0d %0d", abq_tb_pkg::cycle,
                                       abq_tb_pkg::count_mirror));
      end
      if (publish === 1'b1) begin
        publishes++;
        abq_tb_pkg::gate_log($sformatf(
                             "publish %0d %0d %0h %0h %0d %0h %0h %0d",
                             abq_tb_pkg::cycle,
                             abq_tb_pkg::count_mirror,
                             bundle.epoch,
                             bundle.epoch_frac,
                             bundle.pilot_index,
                             bundle.period,
                             bundle.recip,
                             bundle.state
                             ));
      end
    end
  end
endmodule

bind abq_top abq_tb_epoch_monitor u_epoch_monitor (
    .clk(clk),
    .rst_n(rst_n),
    .publish(epoch.publish),
    .restart(epoch.restart),
    .bundle(epoch.bundle)
);
