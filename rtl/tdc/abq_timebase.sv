// Coarse time base with preload
module abq_timebase (
    input logic clk,
    input logic rst_n,
    abq_tdc_ctl_if.timebase ctl,
    output abq_pkg::coarse_t count
);
  import abq_pkg::*;

  coarse_t count_q;
  logic load_allowed;
  logic load_refused_q;

  // A load is taken only while nothing is timed
  assign load_allowed = !ctl.run && (ctl.ch_en == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
      load_refused_q <= 1'b0;
    end else begin
      load_refused_q <= ctl.preload_load && !load_allowed;
      if (ctl.preload_load && load_allowed) begin
        count_q <= ctl.preload;
      end else begin
        count_q <= count_q + 1'b1;
      end
    end
  end

  assign count = count_q;
  assign ctl.count = count_q;
  assign ctl.preload_refused = load_refused_q;

endmodule
