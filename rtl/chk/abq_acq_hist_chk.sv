// Checker of the acquisition histogram banks: the bin queue and each
// read-modify-write
module abq_acq_hist_chk #(
    parameter int unsigned HYPOTHESES = 8,
    parameter int unsigned BIN_W      = 11
) (
    input logic clk,
    input logic rst_n,

    input logic                             flush,
    input logic                             bin_valid,
    input logic                             queue_push,
    input logic                             queue_pop,
    input logic                             queue_full,
    input logic                             queue_empty,
    input logic                             update_write,
    input logic                             sweep,
    input logic                             scan,
    input logic                             ram_en,
    input logic                             ram_we,
    input logic [HYPOTHESES-1:0][BIN_W-1:0] ram_addr,
    input logic [HYPOTHESES-1:0][BIN_W-1:0] update_addr
);

  // Properties that look back or ahead start one cycle after a reset
  logic out_of_reset;

  abq_chk_reset u_reset (
      .clk         (clk),
      .rst_n       (rst_n),
      .out_of_reset(out_of_reset)
  );

  assert property (@(posedge clk) disable iff (!rst_n) bin_valid && !flush |-> queue_push)
  else $error("acq hist: pilot bins dropped at a full queue");

  assert property (@(posedge clk) disable iff (!rst_n) !(queue_push && queue_full))
  else $error("acq hist: push into a full queue");

  assert property (@(posedge clk) disable iff (!rst_n)
      queue_pop |-> !queue_empty && ram_en && !ram_we)
  else $error("acq hist: queue read without an entry or a bank read");

  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset && queue_pop && !flush
      |=> update_write && ram_en && ram_we && ram_addr == update_addr)
  else $error("acq hist: read-modify-write without its write");

  assert property (@(posedge clk) disable iff (!rst_n)
      scan |-> !update_write && !queue_pop && queue_empty)
  else $error("acq hist: update during the scan");

  assert property (@(posedge clk) disable iff (!rst_n) sweep |-> !update_write && !scan)
  else $error("acq hist: update or scan during the clear sweep");

endmodule

bind abq_acq_hist abq_acq_hist_chk #(
    .HYPOTHESES(HYPOTHESES),
    .BIN_W     (BIN_W)
) u_acq_hist_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .flush       (flush),
    .bin_valid   (bin_valid),
    .queue_push  (queue_push),
    .queue_pop   (queue_pop),
    .queue_full  (queue_full),
    .queue_empty (queue_empty),
    .update_write(update_write),
    .sweep       (sweep),
    .scan        (scan),
    .ram_en      (ram_en),
    .ram_we      (ram_we),
    .ram_addr    (ram_addr),
    .update_addr (update_addr)
);
