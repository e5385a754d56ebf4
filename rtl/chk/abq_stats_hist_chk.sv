// Assertions on one residual histogram: the update queue and its drops
module abq_stats_hist_chk #(
    parameter int unsigned DEPTH = 32
) (
    input logic clk,
    input logic rst_n,
    input logic [$clog2(DEPTH+1)-1:0] level,
    input logic [1:0] offer_count,
    input logic [1:0] push_count,
    input logic [1:0] dropped,
    input logic pop,
    input logic head_valid
);

  // Queue bounds
  level_within_depth :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(level) <= DEPTH)
  else $error("stats hist: queue level %0d above its depth", level);

  push_fits :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(level) + 32'(push_count) <= DEPTH)
  else $error("stats hist: push into a full queue");

  pop_needs_entry :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid)
  else $error("stats hist: pop of an empty queue");

  // An entry is dropped only for want of room
  drop_only_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) push_count != offer_count |->
      32'(level) + 32'(push_count) == DEPTH)
  else $error("stats hist: update dropped with room in the queue");

  drop_counts_records :
  assert property (@(posedge clk) disable iff (!rst_n) (push_count == offer_count) == (dropped == '0))
  else $error("stats hist: drop count disagrees with the entries refused");

endmodule

bind abq_stats_hist abq_stats_hist_chk #(
    .DEPTH(DEPTH)
) u_abq_stats_hist_chk (
    .clk(clk),
    .rst_n(rst_n),
    .level(level),
    .offer_count(offer_count),
    .push_count(push_count),
    .dropped(dropped),
    .pop(pop),
    .head_valid(head_valid)
);
