// Cover points of merge ties, both lanes and full input FIFOs
module abq_merge_cover
  import abq_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic         [NUM_INPUTS-1:0] in_valid,
    input timed_event_t [NUM_INPUTS-1:0] in_timed,
    input logic         [     LANES-1:0] lane_valid,
    input lane_event_t  [     LANES-1:0] lane,
    input logic         [NUM_INPUTS-1:0] overflow
);

  localparam int unsigned INPUTS = NUM_INPUTS;

  covergroup merge_cg with function sample (int arrivals, int tied, logic both_lanes,
                                           logic lanes_tied, logic dropped);
    cp_arrivals: coverpoint arrivals {
      bins one = {1};
      bins several = {[2 : INPUTS - 1]};
      bins all = {INPUTS};
    }
    cp_tied: coverpoint tied {
      bins pair = {2};
      bins all = {INPUTS};
    }
    cp_both_lanes: coverpoint both_lanes {bins both = {1'b1};}
    cp_lanes_tied: coverpoint lanes_tied {bins tie = {1'b1};}
    cp_overflow: coverpoint dropped {bins overflow = {1'b1};}
  endgroup

  merge_cg merge = new();

  int arrivals;
  int tied;

  always_comb begin
    arrivals = 0;
    tied = 0;
    for (int input_id = 0; input_id < INPUTS; input_id++) begin
      if (in_valid[input_id]) begin
        int same;
        arrivals++;
        same = 0;
        for (int other = 0; other < INPUTS; other++) begin
          if (in_valid[other] && in_timed[other].time_stamp == in_timed[input_id].time_stamp) same++;
        end
        if (same > tied) tied = same;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && (arrivals != 0 || lane_valid != '0 || overflow != '0)) begin
      merge.sample(arrivals, tied, &lane_valid,
                   &lane_valid && lane[0].time_stamp == lane[1].time_stamp, |overflow);
    end
  end

endmodule

bind abq_merge abq_merge_cover u_merge_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (timed.valid),
    .in_timed  (timed.timed),
    .lane_valid(lanes.valid),
    .lane      (lanes.lane),
    .overflow  (ctl.overflow)
);
