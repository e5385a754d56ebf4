// Merge of the per-input event streams into two lanes in time order
//
// Each input has a skid FIFO whose first four entries are registers, and a
// head is eligible once it is before the capture bound of two cycles earlier.
// The select-and-pop loop closes in one cycle because no time comparison sits
// in it. abq_merge_order compares, a cycle ahead, every window place that the
// next pops can bring forward, so the loop holds only the one-hot choice, the
// pop counts and the muxes that shift the windows and order bits. An arrival
// that lands at the head or second place waits one cycle for its order bits,
// which the bound delay covers.
module abq_merge #(
    parameter int unsigned DEPTH  = 16,
    parameter int unsigned INPUTS = abq_pkg::NUM_INPUTS,
    parameter int unsigned TIME_W = abq_pkg::TIME_W
) (
    input logic                    clk,
    input logic                    rst_n,
          abq_timed_event_if.merge timed,
          abq_lane_if.merge        lanes,
          abq_merge_ctl_if.merge   ctl
);

  localparam int unsigned WINDOW = 4;
  localparam int unsigned ENTRY_W = TIME_W + abq_pkg::CODE_W + abq_pkg::GAP_W;

  typedef logic [TIME_W-1:0] merge_time_t;

  typedef struct packed {
    merge_time_t                time_stamp;
    logic [abq_pkg::CODE_W-1:0] code;
    logic [abq_pkg::GAP_W-1:0]  gap;
  } entry_t;

  // Arrivals
  logic   [INPUTS-1:0] arrive;
  entry_t [INPUTS-1:0] arrive_entry;

  always_comb begin
    for (int input_index = 0; input_index < INPUTS; input_index++) begin
      arrive[input_index] = timed.valid[input_index];
      arrive_entry[input_index].time_stamp = timed.timed[input_index].time_stamp[TIME_W-1:0];
      arrive_entry[input_index].code = timed.timed[input_index].code;
      arrive_entry[input_index].gap = timed.timed[input_index].gap;
    end
  end

  // Capture bound, delayed to match the order pipeline
  abq_pkg::time_t bound_full;
  merge_time_t    bound_order;
  merge_time_t    bound_select;

  assign bound_full = {timed.capture_coarse, {abq_pkg::FINE_W{1'b0}}}
      + abq_pkg::time_t'(abq_pkg::SKEW_MIN);

  always_ff @(posedge clk) begin
    bound_order  <= bound_full[TIME_W-1:0];
    bound_select <= bound_order;
  end

  // Input FIFOs
  logic   [INPUTS-1:0]                         queue_full;
  logic   [INPUTS-1:0]                         queue_empty;
  logic   [INPUTS-1:0][WINDOW-1:0]             present;
  logic   [INPUTS-1:0][       1:0]             fresh;
  entry_t [INPUTS-1:0][WINDOW-1:0]             window_entry;
  logic   [INPUTS-1:0][WINDOW-1:0][TIME_W-1:0] window_time;
  logic   [INPUTS-1:0]                         pop_one;
  logic   [INPUTS-1:0]                         pop_two;

  for (genvar input_index = 0; input_index < INPUTS; input_index++) begin : g_input
    logic [WINDOW-1:0][ENTRY_W-1:0] window_bits;

    abq_merge_queue #(
        .DEPTH (DEPTH),
        .WIDTH (ENTRY_W),
        .WINDOW(WINDOW)
    ) u_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .push      (arrive[input_index]),
        .push_entry(arrive_entry[input_index]),
        .pop_one   (pop_one[input_index]),
        .pop_two   (pop_two[input_index]),
        .full      (queue_full[input_index]),
        .empty     (queue_empty[input_index]),
        .window    (window_bits),
        .present   (present[input_index]),
        .fresh     (fresh[input_index])
    );

    for (genvar place = 0; place < WINDOW; place++) begin : g_place
      assign window_entry[input_index][place] = entry_t'(window_bits[place]);
      assign window_time[input_index][place]  = window_entry[input_index][place].time_stamp;
    end
  end

  // Order bits for the next cycle
  logic [INPUTS-1:0][INPUTS-1:0] head_before;
  logic [INPUTS-1:0][INPUTS-1:0] second_before;
  logic [INPUTS-1:0]             head_eligible;
  logic [INPUTS-1:0]             second_eligible;

  abq_merge_order #(
      .INPUTS(INPUTS),
      .TIME_W(TIME_W),
      .WINDOW(WINDOW)
  ) u_order (
      .clk            (clk),
      .window_time    (window_time),
      .bound          (bound_order),
      .pop_one        (pop_one),
      .pop_two        (pop_two),
      .head_before    (head_before),
      .second_before  (second_before),
      .head_eligible  (head_eligible),
      .second_eligible(second_eligible)
  );

  // Selection
  logic              go;
  logic [INPUTS-1:0] head_known;
  logic [INPUTS-1:0] head_ready;
  logic [INPUTS-1:0] second_ready;
  logic [INPUTS-1:0] lane0_pick;
  logic [INPUTS-1:0] lane1_pick;
  logic              lane1_second;
  logic [INPUTS-1:0] oldest;

  assign go = lanes.ready;

  always_comb begin
    for (int input_index = 0; input_index < INPUTS; input_index++) begin
      head_known[input_index] = present[input_index][0] && !fresh[input_index][0];
      head_ready[input_index] = head_known[input_index] && head_eligible[input_index];
      second_ready[input_index] = present[input_index][1] && !fresh[input_index][1]
          && second_eligible[input_index];
    end
  end

  abq_merge_select #(
      .INPUTS(INPUTS)
  ) u_select (
      .go           (go),
      .head_known   (head_known),
      .head_ready   (head_ready),
      .second_ready (second_ready),
      .head_before  (head_before),
      .second_before(second_before),
      .lane0_pick   (lane0_pick),
      .lane1_pick   (lane1_pick),
      .lane1_second (lane1_second),
      .pop_one      (pop_one),
      .pop_two      (pop_two),
      .oldest       (oldest)
  );

  // Lane registers
  entry_t                                    lane0_entry;
  entry_t                                    lane1_entry;
  abq_pkg::input_id_t                        lane0_input;
  abq_pkg::input_id_t                        lane1_input;
  logic                 [abq_pkg::LANES-1:0] lane_valid;
  abq_pkg::lane_event_t [abq_pkg::LANES-1:0] lane_event;

  always_comb begin
    lane0_entry = '0;
    lane1_entry = '0;
    lane0_input = '0;
    lane1_input = '0;
    for (int input_index = 0; input_index < INPUTS; input_index++) begin
      if (lane0_pick[input_index]) begin
        lane0_entry |= window_entry[input_index][0];
        lane0_input |= abq_pkg::input_id_t'(input_index);
      end
      if (lane1_second ? lane0_pick[input_index] : lane1_pick[input_index]) begin
        lane1_entry |= window_entry[input_index][lane1_second];
        lane1_input |= abq_pkg::input_id_t'(input_index);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_valid <= '0;
    end else begin
      lane_valid[0] <= |lane0_pick;
      lane_valid[1] <= lane1_second || |lane1_pick;
    end
  end

  always_ff @(posedge clk) begin
    lane_event[0].input_id   <= lane0_input;
    lane_event[0].time_stamp <= abq_pkg::time_t'(lane0_entry.time_stamp);
    lane_event[0].code       <= lane0_entry.code;
    lane_event[0].gap        <= lane0_entry.gap;
    lane_event[1].input_id   <= lane1_input;
    lane_event[1].time_stamp <= abq_pkg::time_t'(lane1_entry.time_stamp);
    lane_event[1].code       <= lane1_entry.code;
    lane_event[1].gap        <= lane1_entry.gap;
  end

  assign lanes.valid = lane_valid;
  assign lanes.lane  = lane_event;

  // Watermark
  //
  // W is the older of the bound and the oldest compared head, taken before
  // this cycle's pops. Heads still waiting for their order bits arrived after
  // the bound was taken, so they cannot be older than it.
  merge_time_t watermark_next;
  merge_time_t watermark;

  always_comb begin
    watermark_next = bound_select;
    if (|(oldest & head_eligible)) begin
      watermark_next = '0;
      for (int input_index = 0; input_index < INPUTS; input_index++) begin
        if (oldest[input_index]) watermark_next |= window_time[input_index][0];
      end
    end
  end

  always_ff @(posedge clk) begin
    watermark <= watermark_next;
  end

  assign lanes.watermark = abq_pkg::time_t'(watermark);

  // Overflow pulses
  logic [INPUTS-1:0] overflow;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      overflow <= '0;
    end else begin
      overflow <= arrive & queue_full;
    end
  end

  assign ctl.overflow = abq_pkg::NUM_INPUTS'(overflow);
  assign ctl.pending  = abq_pkg::NUM_INPUTS'(~queue_empty);

endmodule
