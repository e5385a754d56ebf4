// Checker of one pilot's phase detector: the queue never overruns or pops
// when empty, and a kept candidate lies inside the window
module abq_servo_search_chk #(
    parameter int unsigned QUEUE_DEPTH = 8,
    parameter int unsigned PTR_W = 4,
    parameter int unsigned OFFSET_W = 21,
    parameter int unsigned HALF_W = 17
) (
    input logic clk,
    input logic rst_n,

    input logic [   PTR_W-1:0] queue_count,
    input logic [         1:0] push_count,
    input logic                pop,
    input logic                flush,
    input logic                best_valid,
    input logic [OFFSET_W-1:0] best_abs,
    input logic [  HALF_W-1:0] window,
    input logic                clear
);

  // Properties that look back or ahead start one cycle after a reset
  logic out_of_reset;

  abq_chk_reset u_reset (
      .clk         (clk),
      .rst_n       (rst_n),
      .out_of_reset(out_of_reset)
  );

  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= PTR_W'(QUEUE_DEPTH))
  else $error("servo search: pilot queue holds %0d", queue_count);

  assert property (@(posedge clk) disable iff (!rst_n) pop |-> queue_count != '0)
  else $error("servo search: pop from an empty pilot queue");

  assert property (@(posedge clk) disable iff (!rst_n)
      queue_count + PTR_W'(push_count) - PTR_W'(pop) <= PTR_W'(QUEUE_DEPTH))
  else $error("servo search: pilot queue overrun");

  // The window of a period only changes between its decisions, so a kept
  // candidate is inside it whenever the window has stayed put
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset && best_valid && !clear && $stable(
      window
  ) |-> best_abs < OFFSET_W'(window))
  else $error("servo search: kept candidate %0d outside the window %0d", best_abs, window);

endmodule

bind abq_servo_search abq_servo_search_chk #(
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .PTR_W      ($clog2(QUEUE_DEPTH) + 1),
    .OFFSET_W   (OFFSET_W),
    .HALF_W     (HALF_W)
) u_servo_search_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .queue_count(queue_count),
    .push_count (push_count),
    .pop        (pop),
    .flush      (flush),
    .best_valid (best_valid),
    .best_abs   (best_abs),
    .window     (window),
    .clear      (clear)
);
