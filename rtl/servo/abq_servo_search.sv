// Phase detector of one pilot. Its events wait in a small queue straight
// from the lanes and are compared, one per cycle, with the window centre of
// the period being searched. An event before the period is dropped, one at
// or past the reach waits for a later period, and the nearest event inside
// the window is kept for the decision, which may be made once ready is set.
module abq_servo_search #(
    parameter int unsigned QUEUE_DEPTH = 8,
    parameter int unsigned OFFSET_W = 21,
    parameter int unsigned HALF_W = 17
) (
    input logic clk,
    input logic rst_n,

    abq_lane_if.monitor lanes,

    input logic           [abq_pkg::LANES-1:0] pilot,
    input logic                                open,
    input logic                                flush,
    input logic                                search,
    input logic                                clear,
    input abq_pkg::time_t                      centre,
    input logic           [        HALF_W-1:0] half,
    input logic           [        HALF_W-1:0] reach,
    input logic           [        HALF_W-1:0] window,

    output logic                       ready,
    output logic                       best_valid,
    output logic signed [OFFSET_W-1:0] best_offset,
    output logic        [OFFSET_W-1:0] best_abs,
    output logic                       region_outlier,
    output logic                       outside,
    output logic        [         1:0] drop_count
);
  import abq_pkg::*;

  localparam int unsigned QUEUE_PTR_W = $clog2(QUEUE_DEPTH);

  time_t [QUEUE_DEPTH-1:0] queue;
  logic [QUEUE_PTR_W-1:0] write_ptr;
  logic [QUEUE_PTR_W-1:0] read_ptr;
  logic [QUEUE_PTR_W:0] queue_count;
  logic [1:0] push_count;
  logic [LANES-1:0] push;
  logic pop;
  logic cand_valid;
  time_t cand_time;
  time_t cand_diff;
  logic cand_negative;
  logic cand_small;
  logic signed [OFFSET_W-1:0] cand_offset;
  logic [OFFSET_W-1:0] cand_abs;
  logic cand_before;
  logic cand_beyond;
  logic cand_in_window;
  logic consume;

  // Queue, written straight from the lanes
  always_comb begin
    push_count = '0;
    drop_count = '0;
    push = '0;
    if (open) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (pilot[lane]) begin
          if (queue_count + (QUEUE_PTR_W + 1)'(push_count) < (QUEUE_PTR_W + 1)'(QUEUE_DEPTH)) begin
            push[lane] = 1'b1;
            push_count = push_count + 1'b1;
          end else begin
            drop_count = drop_count + 1'b1;
          end
        end
      end
    end
  end

  assign pop = queue_count != '0 && (!cand_valid || consume);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      write_ptr <= '0;
      read_ptr <= '0;
      queue_count <= '0;
      cand_valid <= 1'b0;
    end else begin
      write_ptr <= write_ptr + QUEUE_PTR_W'(push_count);
      read_ptr <= read_ptr + QUEUE_PTR_W'(pop);
      queue_count <= queue_count + (QUEUE_PTR_W + 1)'(push_count) - (QUEUE_PTR_W + 1)'(pop);
      if (pop) begin
        cand_valid <= 1'b1;
      end else if (consume) begin
        cand_valid <= 1'b0;
      end
    end
    if (pop) begin
      cand_time <= queue[read_ptr];
    end
    if (push[0]) begin
      queue[write_ptr] <= lanes.lane[0].time_stamp;
    end
    if (push[1]) begin
      queue[write_ptr+QUEUE_PTR_W'(push[0])] <= lanes.lane[1].time_stamp;
    end
  end

  // Candidate against the window centre
  assign cand_diff = cand_time - centre;
  assign cand_negative = cand_diff[TIME_W-1];
  assign cand_small = cand_negative ? &cand_diff[TIME_W-1:OFFSET_W-1]
      : ~|cand_diff[TIME_W-1:OFFSET_W-1];
  assign cand_offset = cand_diff[OFFSET_W-1:0];
  assign cand_abs = cand_negative ? -cand_diff[OFFSET_W-1:0] : cand_diff[OFFSET_W-1:0];
  assign cand_before = cand_negative && (!cand_small || cand_abs > OFFSET_W'(half));
  assign cand_beyond = !cand_negative && (!cand_small || cand_abs >= OFFSET_W'(reach));
  assign cand_in_window = !cand_before && !cand_beyond && cand_abs < OFFSET_W'(window);
  assign consume = cand_valid && search && !cand_beyond;
  assign outside = consume && !cand_in_window;
  assign ready = cand_valid ? cand_beyond : queue_count == '0;

  // Nearest event in the window
  always_ff @(posedge clk) begin
    if (!rst_n || flush || clear) begin
      best_valid <= 1'b0;
      region_outlier <= 1'b0;
    end else if (consume) begin
      if (cand_in_window && (!best_valid || cand_abs < best_abs)) begin
        best_valid <= 1'b1;
      end
      if (!cand_before && !cand_in_window) begin
        region_outlier <= 1'b1;
      end
    end
    if (consume && cand_in_window && (!best_valid || cand_abs < best_abs)) begin
      best_offset <= cand_offset;
      best_abs <= cand_abs;
    end
  end

endmodule
