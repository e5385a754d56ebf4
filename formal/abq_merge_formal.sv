// Proof harness of the merge: three inputs, 8-entry FIFOs and one tagged event
//
// The inputs are free within the front-end contract. Per-input times rise,
// every new event lies between the bound of the previous capture count and
// the newest count plus the largest skew, the capture count steps by one each
// cycle, and ready is never low two cycles running.
//
// The proofs run by induction, so besides the properties we state the
// invariants that make them inductive, in four layers: the bookkeeping of
// each FIFO and the order bits (STRUCTURE), the global order and the
// watermark (ORDER), the tagged event kept once and intact (TAG), and the
// count of older entries that bounds its wait (LOSS). Each proof task asserts
// one layer and assumes the layers below it, which were proved on their own.
//
// Times are cut to TIME_W bits, which the merge takes as a parameter, and the
// capture count is held below 2^CAPTURE_W. Every time then stays below
// 2^(TIME_W-2), the modular compares agree with plain ones, and the results
// hold for the first 2^CAPTURE_W cycles after reset. Event times lie on a grid
// of 2^GRAIN fine units to keep the solver's arithmetic small.

`define HOLDS(group, expression) \
  begin \
    if (PROVE[group]) assert (expression); \
    else if (TRUST[group]) assume (expression); \
  end

module abq_merge_formal #(
    parameter int unsigned INPUTS = 3,
    parameter int unsigned DEPTH = 8,
    parameter int unsigned TIME_W = 36,
    parameter int unsigned CAPTURE_W = 22,
    // Layers proved and layers assumed: bit 0 STRUCTURE, 1 ORDER, 2 TAG,
    // 3 LOSS, 4 the covers
    parameter logic [4:0] PROVE = 5'b01111,
    parameter logic [4:0] TRUST = 5'b00000,
    // First capture count and the grid of event times in fine units (log2)
    parameter int unsigned START = 4,
    parameter int unsigned GRAIN = 0,
    parameter int unsigned OFFSET_W = 15 - GRAIN
) (
    input logic                                   clk,
    input logic [INPUTS-1:0]                      valid_in,
    input logic [INPUTS-1:0][       OFFSET_W-1:0] offset_in,
    input logic [INPUTS-1:0][abq_pkg::CODE_W-1:0] code_in,
    input logic                                   ready_in,
    input logic                                   tag_in,
    input logic [       1:0]                      tag_select
);
  import abq_pkg::*;

  localparam int unsigned STRUCTURE = 0;
  localparam int unsigned ORDER = 1;
  localparam int unsigned TAG = 2;
  localparam int unsigned LOSS = 3;
  localparam int unsigned COVER = 4;

  localparam int unsigned WINDOW = 4;
  localparam int unsigned SPILL = DEPTH - WINDOW;
  localparam int unsigned ENTRY_W = TIME_W + CODE_W + GAP_W;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned POINTER_W = $clog2(SPILL);
  localparam int unsigned RANK_W = $clog2(INPUTS * DEPTH + 1);

  // Cycles from the bound passing the tagged event until it has left its
  // FIFO. The bound delay takes two, then at most 23 older entries leave two
  // at a time in at least every other cycle.
  localparam int unsigned LIMIT = 26;

  typedef logic [TIME_W-1:0] proof_time_t;

  localparam proof_time_t SKEW_LOW = proof_time_t'(SKEW_MIN);
  localparam int unsigned SPAN = 5 * (1 << FINE_W) - 1;

  function automatic logic earlier(input proof_time_t a, input proof_time_t b);
    proof_time_t difference;
    difference = a - b;
    return difference[TIME_W-1];
  endfunction

  function automatic logic goes_before(input proof_time_t a_time, input int unsigned a_input,
                                       input proof_time_t b_time, input int unsigned b_input);
    return earlier(a_time, b_time) || (a_time == b_time && a_input < b_input);
  endfunction

  function automatic logic in_range(input proof_time_t value);
    return value[TIME_W-1:TIME_W-2] == 2'b00;
  endfunction

  function automatic proof_time_t bound_of(input coarse_t coarse);
    return proof_time_t'({coarse, {FINE_W{1'b0}}}) + SKEW_LOW;
  endfunction

  // Start-up: three reset cycles
  logic [1:0] start = '0;
  logic       rst_n;

  assign rst_n = start == 2'd3;

  always_ff @(posedge clk) begin
    if (!rst_n) start <= start + 2'd1;
  end

  // Capture count
  coarse_t capture;
  coarse_t capture_previous;
  coarse_t capture_before;

  assign capture = (start == 2'd0) ? coarse_t'(START) : capture_previous + coarse_t'(1);

  always_ff @(posedge clk) begin
    capture_previous <= capture;
    capture_before   <= capture_previous;
  end

  always_comb assume (capture < coarse_t'(1 << CAPTURE_W));

  // Front-end contract
  proof_time_t [INPUTS-1:0] time_in;
  proof_time_t [INPUTS-1:0] last_time;
  logic        [INPUTS-1:0] has_last = '0;

  always_comb begin
    for (int input_index = 0; input_index < INPUTS; input_index++) begin
      time_in[input_index] = bound_of(capture_previous) +
          (proof_time_t'(offset_in[input_index]) << GRAIN);
    end
  end

  always_comb begin
    if (start == 2'd0) assume (valid_in == '0);
    for (int input_index = 0; input_index < INPUTS; input_index++) begin
      if (valid_in[input_index]) begin
        assume ((int'(offset_in[input_index]) << GRAIN) <= SPAN);
        if (has_last[input_index]) assume (earlier(last_time[input_index], time_in[input_index]));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int input_index = 0; input_index < INPUTS; input_index++) begin
      if (valid_in[input_index]) begin
        last_time[input_index] <= time_in[input_index];
        has_last[input_index]  <= 1'b1;
      end
    end
  end

  // Ready low for one cycle at a time
  logic ready_previous = 1'b1;

  always_comb assume (ready_in || ready_previous);

  always_ff @(posedge clk) ready_previous <= ready_in;

  // Design
  abq_timed_event_if timed ();
  abq_lane_if lanes ();
  abq_merge_ctl_if merge_ctl ();

  always_comb begin
    timed.valid = '0;
    timed.timed = '0;
    for (int input_index = 0; input_index < INPUTS; input_index++) begin
      timed.valid[input_index] = valid_in[input_index];
      timed.timed[input_index].time_stamp = time_t'(time_in[input_index]);
      timed.timed[input_index].code = code_in[input_index];
    end
    timed.capture_coarse = capture;
    lanes.ready = ready_in;
  end

  abq_merge #(
      .DEPTH (DEPTH),
      .INPUTS(INPUTS),
      .TIME_W(TIME_W)
  ) u_merge (
      .clk  (clk),
      .rst_n(rst_n),
      .timed(timed),
      .lanes(lanes),
      .ctl  (merge_ctl)
  );

  proof_time_t [LANES-1:0] lane_time;
  int unsigned             lane_input[LANES];
  proof_time_t             watermark;

  always_comb begin
    for (int lane_index = 0; lane_index < LANES; lane_index++) begin
      lane_time[lane_index]  = lanes.lane[lane_index].time_stamp[TIME_W-1:0];
      lane_input[lane_index] = int'(lanes.lane[lane_index].input_id);
    end
    watermark = lanes.watermark[TIME_W-1:0];
  end

  // FIFO contents in order, read from the design
  logic        [INPUTS-1:0][  DEPTH-1:0]             held;
  proof_time_t [INPUTS-1:0][  DEPTH-1:0]             held_time;
  logic        [INPUTS-1:0][  DEPTH-1:0][CODE_W-1:0] held_code;
  logic        [INPUTS-1:0][COUNT_W-1:0]             held_count;
  logic        [INPUTS-1:0][        1:0]             held_fresh;

  for (genvar input_index = 0; input_index < INPUTS; input_index++) begin : g_view
    logic [WINDOW-1:0][ENTRY_W-1:0] window;
    logic [SPILL-1:0][ENTRY_W-1:0] spill;
    logic [POINTER_W-1:0] spill_head;
    logic [POINTER_W-1:0] spill_head_next;
    logic [POINTER_W-1:0] spill_tail;
    logic [WINDOW-1:0] present;

    assign window = u_merge.g_input[input_index].u_queue.window;
    assign spill = u_merge.g_input[input_index].u_queue.spill;
    assign spill_head = u_merge.g_input[input_index].u_queue.spill_head;
    assign spill_head_next = u_merge.g_input[input_index].u_queue.spill_head_next;
    assign spill_tail = u_merge.g_input[input_index].u_queue.spill_tail;
    assign present = u_merge.g_input[input_index].u_queue.present;
    assign held_count[input_index] = u_merge.g_input[input_index].u_queue.count;
    assign held_fresh[input_index] = u_merge.g_input[input_index].u_queue.fresh;

    always_comb begin
      for (int place = 0; place < DEPTH; place++) begin
        logic [ENTRY_W-1:0] entry;
        if (place < WINDOW) begin
          entry = window[place];
        end else begin
          entry = spill[POINTER_W'(int'(spill_head)+place-WINDOW)];
        end
        held[input_index][place] = COUNT_W'(place) < held_count[input_index];
        held_time[input_index][place] = entry[ENTRY_W-1-:TIME_W];
        held_code[input_index][place] = entry[GAP_W+:CODE_W];
      end
    end

    // FIFO bookkeeping
    always_comb begin
      if (start != 2'd0) begin
        `HOLDS(STRUCTURE, held_count[input_index] <= COUNT_W'(DEPTH))
        for (int place = 0; place < WINDOW; place++) begin
          `HOLDS(STRUCTURE, present[place] == held[input_index][place])
        end
        if (held_fresh[input_index][0]) `HOLDS(STRUCTURE, held_count[input_index] == COUNT_W'(1))
        if (held_fresh[input_index][1]) `HOLDS(STRUCTURE, held_count[input_index] == COUNT_W'(2))
        `HOLDS(STRUCTURE, spill_head_next == spill_head + POINTER_W'(1))
        `HOLDS(
            STRUCTURE,
            spill_tail == spill_head + POINTER_W'((held_count[input_index] > COUNT_W'(WINDOW)) ? held_count[input_index] - COUNT_W'(WINDOW) : '0))
        if (!rst_n)
          `HOLDS(STRUCTURE, held_count[input_index] == '0 && held_fresh[input_index] == '0)
      end
    end
  end

  // Order bits and bounds, read from the design
  logic [INPUTS-1:0][INPUTS-1:0] head_first;
  logic [INPUTS-1:0][INPUTS-1:0] low_second;
  logic [INPUTS-1:0][INPUTS-1:0] high_second;
  logic [INPUTS-1:0] head_eligible;
  logic [INPUTS-1:0] second_eligible;
  proof_time_t bound_order;
  proof_time_t bound_select;

  assign head_first = u_merge.u_order.head_first_q;
  assign low_second = u_merge.u_order.low_second_q;
  assign high_second = u_merge.u_order.high_second_q;
  assign head_eligible = u_merge.u_order.head_eligible;
  assign second_eligible = u_merge.u_order.second_eligible;
  assign bound_order = u_merge.bound_order;
  assign bound_select = u_merge.bound_select;

  // Tagged event
  logic                     tag_taken = 1'b0;
  logic                     tag_check = 1'b0;
  logic                     tag_dropped = 1'b0;
  logic                     tag_out = 1'b0;
  logic                     tag_passed = 1'b0;
  logic        [       5:0] tag_age = '0;
  logic        [       1:0] tag_input;
  proof_time_t              tag_time;
  logic        [CODE_W-1:0] tag_code;
  logic        [ LANES-1:0] tag_on_lane;
  logic                     tag_waiting;

  assign tag_waiting = tag_taken && !tag_check && !tag_dropped && !tag_out;

  always_comb begin
    for (int lane_index = 0; lane_index < LANES; lane_index++) begin
      tag_on_lane[lane_index] = tag_taken && lanes.valid[lane_index]
          && lane_input[lane_index] == int'(tag_input) && lane_time[lane_index] == tag_time;
    end
  end

  always_ff @(posedge clk) begin
    if (!tag_taken && rst_n && tag_in && tag_select < 2'(INPUTS) && valid_in[tag_select]) begin
      tag_taken <= 1'b1;
      tag_check <= 1'b1;
      tag_input <= tag_select;
      tag_time  <= time_in[tag_select];
      tag_code  <= code_in[tag_select];
    end
    if (tag_check) begin
      tag_check <= 1'b0;
      if (merge_ctl.overflow[tag_input]) tag_dropped <= 1'b1;
    end
    if (|tag_on_lane) tag_out <= 1'b1;
    if (tag_taken && earlier(tag_time, bound_of(capture))) tag_passed <= 1'b1;
    if (tag_passed && tag_age != '1) tag_age <= tag_age + 6'd1;
  end

  // Entries older than the tag, and where the tag is held
  logic [RANK_W-1:0] older;
  logic              tag_held;
  logic              tag_code_kept;

  always_comb begin
    older = '0;
    tag_held = 1'b0;
    tag_code_kept = 1'b1;
    for (int input_index = 0; input_index < INPUTS; input_index++) begin
      for (int place = 0; place < DEPTH; place++) begin
        if (held[input_index][place]) begin
          if (goes_before(
                  held_time[input_index][place], input_index, tag_time, int'(tag_input)
              )) begin
            older = older + RANK_W'(1);
          end
          if (input_index == int'(tag_input) && held_time[input_index][place] == tag_time) begin
            tag_held = 1'b1;
            tag_code_kept = held_code[input_index][place] == tag_code;
          end
        end
      end
    end
  end

  // Last event out and the watermark of the last cycle
  logic        have_last = 1'b0;
  proof_time_t last_out_time;
  int unsigned last_out_input;
  proof_time_t watermark_previous;
  logic        watermark_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (rst_n && lanes.valid[0]) begin
      have_last      <= 1'b1;
      last_out_time  <= lanes.valid[1] ? lane_time[1] : lane_time[0];
      last_out_input <= lanes.valid[1] ? lane_input[1] : lane_input[0];
    end
    watermark_previous <= watermark;
    watermark_seen <= rst_n;
  end

  // STRUCTURE: start-up, capture count, bounds, order inside each FIFO and
  // order bits that match the stored times
  always_comb begin
    if (start != 2'd0) begin
      `HOLDS(STRUCTURE, capture == capture_previous + coarse_t'(1))
      `HOLDS(STRUCTURE, capture_previous >= coarse_t'(START))
      `HOLDS(STRUCTURE, bound_order == bound_of(capture_previous))
      if (!rst_n) `HOLDS(STRUCTURE, u_merge.lane_valid == '0)
    end
    if (start >= 2'd2) begin
      `HOLDS(STRUCTURE, capture_previous == capture_before + coarse_t'(1))
      `HOLDS(STRUCTURE, bound_select == bound_of(capture_before))
    end
    for (int input_index = 0; input_index < INPUTS; input_index++) begin
      if (has_last[input_index]) `HOLDS(STRUCTURE, in_range(last_time[input_index]))
    end

    if (rst_n) begin
      for (int input_index = 0; input_index < INPUTS; input_index++) begin
        for (int place = 0; place < DEPTH; place++) begin
          if (held[input_index][place]) begin
            `HOLDS(STRUCTURE, in_range(held_time[input_index][place]))
            `HOLDS(STRUCTURE, has_last[input_index])
            `HOLDS(STRUCTURE, !earlier(last_time[input_index], held_time[input_index][place]))
            if (place > 0) begin
              `HOLDS(STRUCTURE, earlier(held_time[input_index][place-1],
                                        held_time[input_index][place]))
            end
          end
        end
        if (held_fresh[input_index][0]) begin
          `HOLDS(STRUCTURE, !earlier(held_time[input_index][0], bound_select))
        end
        if (held_fresh[input_index][1]) begin
          `HOLDS(STRUCTURE, !earlier(held_time[input_index][1], bound_select))
        end
      end

      for (int low = 0; low < INPUTS; low++) begin
        if (held[low][0] && !held_fresh[low][0]) begin
          `HOLDS(STRUCTURE, head_eligible[low] == earlier(held_time[low][0], bound_select))
        end
        if (held[low][1] && !held_fresh[low][1]) begin
          `HOLDS(STRUCTURE, second_eligible[low] == earlier(held_time[low][1], bound_select))
        end
        for (int high = low + 1; high < INPUTS; high++) begin
          if (held[low][0] && !held_fresh[low][0] && held[high][0] && !held_fresh[high][0]) begin
            `HOLDS(STRUCTURE, head_first[low][high] == !earlier(held_time[high][0],
                                                                held_time[low][0]))
          end
          if (held[low][1] && !held_fresh[low][1] && held[high][0] && !held_fresh[high][0]) begin
            `HOLDS(STRUCTURE, low_second[low][high] == !earlier(held_time[high][0],
                                                                held_time[low][1]))
          end
          if (held[low][0] && !held_fresh[low][0] && held[high][1] && !held_fresh[high][1]) begin
            `HOLDS(STRUCTURE, high_second[low][high] == !earlier(held_time[high][1],
                                                                 held_time[low][0]))
          end
        end
      end
    end
  end

  // ORDER: lanes in time order, not before the watermark, which never falls;
  // nothing held is older than what has left
  always_comb begin
    if (!rst_n) `HOLDS(ORDER, !have_last && !watermark_seen)
    if (rst_n) begin
      // properties
      if (lanes.valid[0] && have_last) begin
        `HOLDS(ORDER, !goes_before(lane_time[0], lane_input[0], last_out_time, last_out_input))
      end
      if (lanes.valid[1]) begin
        `HOLDS(ORDER, lanes.valid[0])
        `HOLDS(ORDER, goes_before(lane_time[0], lane_input[0], lane_time[1], lane_input[1]))
      end
      if (!ready_previous) `HOLDS(ORDER, lanes.valid == '0)
      if (watermark_seen) begin
        `HOLDS(ORDER, !earlier(watermark, watermark_previous))
        if (lanes.valid[0]) `HOLDS(ORDER, !earlier(lane_time[0], watermark_previous))
        if (lanes.valid[1]) `HOLDS(ORDER, !earlier(lane_time[1], watermark_previous))
      end

      // invariants
      for (int input_index = 0; input_index < INPUTS; input_index++) begin
        for (int place = 0; place < DEPTH; place++) begin
          if (held[input_index][place]) begin
            if (have_last) begin
              `HOLDS(ORDER, goes_before(last_out_time, last_out_input,
                                        held_time[input_index][place], input_index))
            end
            for (int lane_index = 0; lane_index < LANES; lane_index++) begin
              if (lanes.valid[lane_index]) begin
                `HOLDS(ORDER, goes_before(lane_time[lane_index], lane_input[lane_index],
                                          held_time[input_index][place], input_index))
              end
            end
            `HOLDS(ORDER, !earlier(held_time[input_index][place], watermark))
          end
        end
      end
      for (int lane_index = 0; lane_index < LANES; lane_index++) begin
        if (lanes.valid[lane_index]) begin
          `HOLDS(ORDER, in_range(lane_time[lane_index]))
          `HOLDS(ORDER, earlier(lane_time[lane_index], bound_select))
          `HOLDS(ORDER, !earlier(lane_time[lane_index], watermark))
        end
      end
      if (have_last) begin
        `HOLDS(ORDER, in_range(last_out_time))
        `HOLDS(ORDER, earlier(last_out_time, bound_select))
      end
      `HOLDS(ORDER, in_range(watermark))
      `HOLDS(ORDER, !earlier(bound_select, watermark))
    end
  end

  // TAG: the tagged event keeps its data, leaves once and in time
  always_comb begin
    if (tag_passed || tag_check || tag_out || tag_dropped) `HOLDS(TAG, tag_taken)
    if (!tag_passed) `HOLDS(TAG, tag_age == '0)
    if (tag_taken) begin
      `HOLDS(TAG, rst_n && int'(tag_input) < INPUTS)
      `HOLDS(TAG, has_last[tag_input] && !earlier(last_time[tag_input], tag_time))
      `HOLDS(TAG, in_range(tag_time))
      `HOLDS(TAG, tag_code_kept)
    end
    if (rst_n) begin
      // properties
      `HOLDS(TAG, !(tag_out && |tag_on_lane))
      `HOLDS(TAG, tag_on_lane != 2'b11)
      if (tag_on_lane[0]) `HOLDS(TAG, lanes.lane[0].code == tag_code)
      if (tag_on_lane[1]) `HOLDS(TAG, lanes.lane[1].code == tag_code)

      // invariants
      if (tag_check) `HOLDS(TAG, merge_ctl.overflow[tag_input] || tag_held)
      if (tag_dropped) `HOLDS(TAG, !tag_held)
      if (tag_waiting) `HOLDS(TAG, tag_held || tag_on_lane != '0)
      if (tag_out) begin
        `HOLDS(TAG, have_last)
        `HOLDS(TAG, !goes_before(last_out_time, last_out_input, tag_time, int'(tag_input)))
      end
      if (tag_passed) `HOLDS(TAG, earlier(tag_time, bound_of(capture_previous)))
      if (tag_age != '0) `HOLDS(TAG, earlier(tag_time, bound_select))
    end
  end

  // LOSS: entries older than the tagged event leave two at a time, so the
  // tag leaves its FIFO within LIMIT cycles of the bound passing it
  always_comb begin
    if (rst_n && tag_waiting && tag_on_lane == '0 && tag_age >= 6'd2) begin
      `HOLDS(LOSS, int'(tag_age) + int'(older) + int'(ready_previous) <= LIMIT)
    end
  end

  // Covers: full FIFOs, both lanes from one FIFO, a long wait
  always_comb begin
    if (rst_n && PROVE[COVER]) begin
      cover (merge_ctl.overflow[0]);
      cover (lanes.valid[1] && lane_input[0] == lane_input[1]);
      cover (tag_on_lane != '0 && tag_age >= 6'd8);
    end
  end

endmodule

`undef HOLDS
