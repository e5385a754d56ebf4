// Assertions on one residual histogram: the update queue, its drops and the
// read-modify-write pipeline
module abq_stats_hist_chk #(
    parameter int unsigned DEPTH = 32
) (
    input logic clk,
    input logic rst_n,

    // Queue
    input logic [$clog2(DEPTH+1)-1:0] level,
    input logic [1:0] offer_count,
    input logic [1:0] push_count,
    input logic dropped,
    input logic pop,
    input logic head_bank,

    // Pipeline
    input logic add_valid,
    input logic [7:0] add_bin,
    input logic add_bank,
    input logic add_from_write,
    input logic add_from_written,
    input logic [3:0] add_from_ram,
    input logic write_valid,
    input logic [7:0] write_bin,
    input logic write_bank,

    // RAM copies, two per bank
    input logic [3:0] ram_read,
    input logic [3:0] ram_write,

    // Window and clear
    input logic window_read,
    input logic window_bank,
    input logic clear,
    input logic clear_bank
);

  logic written_valid;
  logic [7:0] written_bin;
  logic written_bank;

  always_ff @(posedge clk) begin
    written_valid <= rst_n && write_valid;
    written_bin   <= write_bin;
    written_bank  <= write_bank;
  end

  // Queue bounds
  level_within_depth :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(level) <= DEPTH)
  else $error("stats hist: queue level %0d above its depth", level);

  push_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(level) + 32'(push_count) - 32'(pop) <= DEPTH)
  else $error("stats hist: push into a full queue");

  // The queue drains one entry in every cycle in which it holds one
  pop_while_queued :
  assert property (@(posedge clk) disable iff (!rst_n) pop == (level != '0))
  else $error("stats hist: queue holds %0d entries and none leaves", level);

  // An entry is dropped only for want of room
  drop_only_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) dropped |->
      32'(level) == DEPTH && offer_count == 2'd2)
  else $error("stats hist: update dropped with room in the queue");

  drop_counts_records :
  assert property (@(posedge clk) disable iff (!rst_n) (push_count != offer_count) == dropped)
  else $error("stats hist: drop count disagrees with the entries refused");

  // The count at the add has one source at most, and it is forwarded
  // exactly when one of the two updates ahead wrote the same bin
  one_source :
  assert property (@(posedge clk) disable iff (!rst_n) add_valid |-> $onehot0(
      {add_from_write, add_from_written, add_from_ram}
  ))
  else $error("stats hist: several sources for one count");

  forward_from_write :
  assert property (@(posedge clk) disable iff (!rst_n) add_valid |-> add_from_write ==
      (write_valid && write_bin == add_bin && write_bank == add_bank))
  else $error("stats hist: forward from the write stage disagrees with the bins");

  forward_from_written :
  assert property (@(posedge clk) disable iff (!rst_n) add_valid |-> add_from_written ==
      (!add_from_write && written_valid && written_bin == add_bin && written_bank == add_bank))
  else $error("stats hist: forward from the last write disagrees with the bins");

  // A single-port copy takes a read or a write in a cycle, never both
  one_access_per_copy :
  assert property (@(posedge clk) disable iff (!rst_n) (ram_read & ram_write) == '0)
  else $error("stats hist: read and write of one RAM copy in one cycle");

  // A bank in use by the window or a clear has no update in flight
  window_apart_from_updates :
  assert property (@(posedge clk) disable iff (!rst_n) window_read |->
      !(pop && head_bank == window_bank) && !(add_valid && add_bank == window_bank)
      && !(write_valid && write_bank == window_bank))
  else $error("stats hist: window read of a bank with an update in flight");

  clear_apart_from_updates :
  assert property (@(posedge clk) disable iff (!rst_n) clear |->
      !(add_valid && add_bank == clear_bank) && !(write_valid && write_bank == clear_bank))
  else $error("stats hist: bank cleared with an update in flight");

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
    .head_bank(head.bank),
    .add_valid(add_valid),
    .add_bin(add_bin),
    .add_bank(add_bank),
    .add_from_write(add_from_write),
    .add_from_written(add_from_written),
    .add_from_ram(add_from_ram),
    .write_valid(write_valid),
    .write_bin(write_bin),
    .write_bank(write_bank),
    .ram_read(ram_read),
    .ram_write(ram_write),
    .window_read(window_read),
    .window_bank(window_bank),
    .clear(clear),
    .clear_bank(clear_bank)
);
