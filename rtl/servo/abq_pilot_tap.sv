// Pilot events and the watermark off the lanes. Each pilot's lane flags go
// to its own queue; the first pilot for the open-loop generator and the
// loop's start comes from the pilot named by select, registered once.
module abq_pilot_tap (
    input logic clk,
    input logic rst_n,

    abq_lane_if.monitor lanes,

    input logic select,

    output logic           [abq_pkg::LANES-1:0] pilot_a,
    output logic           [abq_pkg::LANES-1:0] pilot_b,
    output logic                                pilot_seen,
    output abq_pkg::time_t                      pilot_time,
    output abq_pkg::time_t                      watermark_late
);
  import abq_pkg::*;

  time_t watermark;
  logic [LANES-1:0] pilot;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      pilot_a[lane] = lanes.valid[lane] && lanes.lane[lane].input_id == INPUT_W'(PILOT_INPUT);
      pilot_b[lane] = lanes.valid[lane] && lanes.lane[lane].input_id == INPUT_W'(PILOT_B_INPUT);
    end
  end

  assign pilot = select ? pilot_b : pilot_a;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pilot_seen <= 1'b0;
    end else begin
      pilot_seen <= |pilot;
    end
    pilot_time <= pilot[0] ? lanes.lane[0].time_stamp : lanes.lane[1].time_stamp;
    watermark <= lanes.watermark;
    watermark_late <= watermark;
  end

endmodule
