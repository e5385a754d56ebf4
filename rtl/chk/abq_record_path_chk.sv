// Assertions on the record path across units: the run state at the slot
// map's output and at the DMA's port, and IDLE against records of a stopped
// run still on their way
module abq_record_path_chk (
    input logic clk,
    input logic rst_n,
    input logic run,
    input logic idle,
    input logic error,
    input logic [abq_pkg::LANES-1:0] slot_valid,
    input logic slot_run,
    input logic decoy_holding,
    input logic [abq_pkg::LANES-1:0] sift_valid,
    input logic sift_holding,
    input logic [abq_pkg::LANES-1:0] dma_valid,
    input logic dma_run
);
  localparam int unsigned FALLS_W = 16;

  // Records travel only inside a run
  slot_records_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) |slot_valid |-> slot_run)
  else $error("record path: a record left the slot map with rec.run low");

  dma_records_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) |dma_valid |-> dma_run)
  else $error("record path: a record reached the DMA with rec.run low");

  // Once RUN reads 0, IDLE stays clear outside the error state while a
  // record of the run is at the slot map's output, in the decoy counters,
  // inside the sifting unit or at the DMA's port
  idle_clear_at_slot_output :
  assert property (@(posedge clk) disable iff (!rst_n) !run && !error && |slot_valid |-> !idle)
  else $error("record path: IDLE set with a record at the slot map's output");

  idle_clear_in_decoy :
  assert property (@(posedge clk) disable iff (!rst_n) !run && !error && decoy_holding |-> !idle)
  else $error("record path: IDLE set with a record in the decoy counters");

  idle_clear_at_sift_port :
  assert property (@(posedge clk) disable iff (!rst_n) !run && !error && |sift_valid |-> !idle)
  else $error("record path: IDLE set with a record at the sifting unit's port");

  idle_clear_in_sift :
  assert property (@(posedge clk) disable iff (!rst_n) !run && !error && sift_holding |-> !idle)
  else $error("record path: IDLE set with a record held by the sifting unit");

  idle_clear_at_dma_port :
  assert property (@(posedge clk) disable iff (!rst_n) !run && !error && |dma_valid |-> !idle)
  else $error("record path: IDLE set with a record at the DMA's port");

  // Every fall of RUN reaches the slot map's output and then the DMA's port
  // once, in order
  logic [FALLS_W-1:0] written_falls;
  logic [FALLS_W-1:0] slot_falls;
  logic [FALLS_W-1:0] dma_falls;
  logic run_before;
  logic slot_run_before;
  logic dma_run_before;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_falls <= '0;
      slot_falls <= '0;
      dma_falls <= '0;
      run_before <= 1'b0;
      slot_run_before <= 1'b0;
      dma_run_before <= 1'b0;
    end else begin
      written_falls <= written_falls + FALLS_W'(run_before && !run);
      slot_falls <= slot_falls + FALLS_W'(slot_run_before && !slot_run);
      dma_falls <= dma_falls + FALLS_W'(dma_run_before && !dma_run);
      run_before <= run;
      slot_run_before <= slot_run;
      dma_run_before <= dma_run;
    end
  end

  slot_falls_follow_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_falls == written_falls || slot_falls + 1'b1 == written_falls)
  else $error("record path: rec.run fell at the slot map other than once per fall of RUN");

  dma_falls_follow_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_falls <= slot_falls && dma_falls + FALLS_W'(3) > slot_falls)
  else
    $error("record path: the run state fell at the DMA other than once per fall at the slot map");

endmodule

bind abq_top abq_record_path_chk u_abq_record_path_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .run          (u_csr.run),
    .idle         (u_csr.dma_idle),
    .error        (u_csr.dma.error),
    .slot_valid   (rec.valid),
    .slot_run     (rec.run),
    .decoy_holding(u_decoy.looked_valid != '0),
    .sift_valid   (rec_classed.valid),
    .sift_holding (u_sift.holding),
    .dma_valid    (rec_dma.valid),
    .dma_run      (rec_dma.run)
);
