// Lane order, watermark, hold and overflow checks of the merge
module abq_merge_chk #(
    parameter int unsigned INPUTS = 9,
    parameter int unsigned TIME_W = 60
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      ready,
    input logic                 [abq_pkg::LANES-1:0] lane_valid,
    input abq_pkg::lane_event_t [abq_pkg::LANES-1:0] lane_event,
    input logic                 [        TIME_W-1:0] watermark,
    input logic                 [        INPUTS-1:0] arrive,
    input logic                 [        INPUTS-1:0] queue_full,
    input logic                 [        INPUTS-1:0] overflow,
    input abq_pkg::coarse_t                          capture_coarse
);

  typedef logic [TIME_W-1:0] check_time_t;

  function automatic logic earlier(input check_time_t a, input check_time_t b);
    check_time_t difference;
    difference = a - b;
    return difference[TIME_W-1];
  endfunction

  function automatic logic goes_before(input check_time_t a_time, input abq_pkg::input_id_t a_input,
                                       input check_time_t b_time,
                                       input abq_pkg::input_id_t b_input);
    return earlier(a_time, b_time) || (a_time == b_time && a_input < b_input);
  endfunction

  check_time_t [abq_pkg::LANES-1:0] lane_time;

  assign lane_time[0] = lane_event[0].time_stamp[TIME_W-1:0];
  assign lane_time[1] = lane_event[1].time_stamp[TIME_W-1:0];

  // Properties that look back or ahead start one cycle after a reset
  logic out_of_reset;

  abq_chk_reset u_reset (
      .clk         (clk),
      .rst_n       (rst_n),
      .out_of_reset(out_of_reset)
  );

  // Reset history
  //
  // The watermark pipeline is not reset; it holds the bound after two reset
  // cycles, so the watermark checks start only after a reset of three cycles.
  logic [1:0] reset_length;
  logic       long_reset;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      reset_length <= '0;
    end else begin
      if (reset_length != 2'd3) reset_length <= reset_length + 2'd1;
      long_reset <= reset_length >= 2'd2;
    end
  end

  // Lanes
  a_lane1_with_lane0 :
  assert property (@(posedge clk) disable iff (!rst_n) lane_valid[1] |-> lane_valid[0]);

  a_lane_order :
  assert property (@(posedge clk) disable iff (!rst_n) lane_valid[1] |-> goes_before(
      lane_time[0], lane_event[0].input_id, lane_time[1], lane_event[1].input_id
  ));

  a_hold_after_ready_low :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset && !ready |=> lane_valid == '0);

  // Time-base loads
  //
  // A load moves the capture count anywhere, with every input disabled, and
  // restarts the watermark from the new count, so the watermark checks pause
  // for a few cycles after the capture count fails to step by one.
  logic [2:0] since_load;

  always_ff @(posedge clk) begin
    if (!rst_n) since_load <= '0;
    else if (capture_coarse != $past(capture_coarse) + 1'b1) since_load <= '0;
    else if (since_load != '1) since_load <= since_load + 1'b1;
  end

  logic settled;
  assign settled = since_load == '1;

  // The stream leaves in time order. A load restarts the order from the new
  // count, so the last event out is forgotten while the checks pause.
  logic               have_last;
  check_time_t        last_time;
  abq_pkg::input_id_t last_input;

  always_ff @(posedge clk) begin
    if (!rst_n || !settled) begin
      have_last <= 1'b0;
    end else if (lane_valid[0]) begin
      have_last  <= 1'b1;
      last_time  <= lane_valid[1] ? lane_time[1] : lane_time[0];
      last_input <= lane_valid[1] ? lane_event[1].input_id : lane_event[0].input_id;
    end
  end

  a_stream_order :
  assert property (@(posedge clk) disable iff (!rst_n) lane_valid[0] && have_last |-> goes_before(
      last_time, last_input, lane_time[0], lane_event[0].input_id
  ));

  // Watermark
  a_lane0_not_before_watermark :
  assert property (@(posedge clk) disable iff (!rst_n || !long_reset || !settled) lane_valid[0] |-> !earlier(
      lane_time[0], $past(watermark)
  ));

  a_lane1_not_before_watermark :
  assert property (@(posedge clk) disable iff (!rst_n || !long_reset || !settled) lane_valid[1] |-> !earlier(
      lane_time[1], $past(watermark)
  ));

  a_watermark_rises :
  assert property (@(posedge clk) disable iff (!rst_n || !long_reset || !settled) !earlier(
      watermark, $past(watermark)
  ));

  // Each input leaves in its own time order. A load may move the count
  // backwards with events of an input still queued, so the history restarts.
  logic        [INPUTS-1:0] input_have_last;
  check_time_t [INPUTS-1:0] input_last_time;

  always_ff @(posedge clk) begin
    if (!rst_n || !settled) begin
      input_have_last <= '0;
    end else begin
      for (int lane = 0; lane < abq_pkg::LANES; lane++) begin
        if (lane_valid[lane] && lane_event[lane].input_id < INPUTS) begin
          input_have_last[lane_event[lane].input_id] <= 1'b1;
          input_last_time[lane_event[lane].input_id] <= lane_time[lane];
        end
      end
    end
  end

  for (genvar lane = 0; lane < abq_pkg::LANES; lane++) begin : g_lane
    a_input_order :
    assert property (@(posedge clk) disable iff (!rst_n || !settled)
        lane_valid[lane] && input_have_last[lane_event[lane].input_id]
        |-> earlier(
        input_last_time[lane_event[lane].input_id], lane_time[lane]
    ));
  end

  // Overflow
  for (genvar input_index = 0; input_index < INPUTS; input_index++) begin : g_input
    a_full_push_pulses :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_of_reset && arrive[input_index] && queue_full[input_index] |=> overflow[input_index]);

    a_pulse_only_on_full_push :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_of_reset && !(arrive[input_index] && queue_full[input_index])
        |=> !overflow[input_index]);
  end

endmodule

bind abq_merge abq_merge_chk #(
    .INPUTS(INPUTS),
    .TIME_W(TIME_W)
) u_merge_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .ready         (lanes.ready),
    .lane_valid    (lane_valid),
    .lane_event    (lane_event),
    .watermark     (watermark),
    .arrive        (arrive),
    .queue_full    (queue_full),
    .overflow      (overflow),
    .capture_coarse(timed.capture_coarse)
);
