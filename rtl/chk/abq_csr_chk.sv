// Assertions on the register file, bound into abq_csr
module abq_csr_chk #(
    parameter int unsigned PULSES = 1
) (
    input logic clk,
    input logic rst_n,

    // APB
    input logic                           psel,
    input logic                           penable,
    input logic                           pwrite,
    input logic [abq_pkg::APB_ADDR_W-1:0] paddr,
    input logic [abq_pkg::APB_DATA_W-1:0] pwdata,
    input logic [abq_pkg::APB_DATA_W-1:0] prdata,
    input logic                           pready,
    input logic                           pslverr,

    // Interrupt
    input logic                      irq,
    input logic [abq_pkg::IRQ_W-1:0] irq_cause,
    input logic [abq_pkg::IRQ_W-1:0] irq_mask,

    // RUN as the DMA sees it
    input logic run,
    input logic dma_run,
    input logic sift_busy,

    // Self-clearing commands
    input logic [PULSES-1:0] pulses
);

  // Completer
  ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready);

  error_only_with_ready :
  assert property (@(posedge clk) pslverr |-> pready);

  ready_only_in_access :
  assert property (@(posedge clk) pready |-> psel && penable);

  rdata_moves_only_for_transfer :
  assert property (@(posedge clk) rst_n && !psel |=> $stable(prdata));

  // Requester, as the completer relies on it
  request_held_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !pready |=> psel && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ));

  enable_only_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> penable);

  // Interrupt follows the masked causes by one cycle
  irq_is_masked_or :
  assert property (@(posedge clk) rst_n |=> irq == $past(|(irq_cause & irq_mask)));

  // The DMA runs while RUN is set, and on for one cycle past a busy sifting
  // unit; with the sifting unit idle it sees RUN as written
  dma_runs_with_run :
  assert property (@(posedge clk) disable iff (!rst_n) run |-> dma_run);

  dma_runs_past_sift_busy :
  assert property (@(posedge clk) disable iff (!rst_n) sift_busy |=> dma_run);

  dma_stops_with_sift_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !sift_busy |=> dma_run == run);

  // Commands last one cycle
  for (genvar i = 0; i < PULSES; i++) begin : g_pulse
    pulse_one_cycle :
    assert property (@(posedge clk) rst_n && pulses[i] |=> !pulses[i]);
  end

endmodule

bind abq_csr abq_csr_chk #(
    .PULSES(9)
) u_abq_csr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .psel(apb.psel),
    .penable(apb.penable),
    .pwrite(apb.pwrite),
    .paddr(apb.paddr),
    .pwdata(apb.pwdata),
    .prdata(apb.prdata),
    .pready(apb.pready),
    .pslverr(apb.pslverr),
    .irq(irq),
    .irq_cause(irq_cause),
    .irq_mask(irq_mask),
    .run(run),
    .dma_run(dma.run),
    .sift_busy(sift.busy),
    .pulses({
      tdc.preload_load,
      tdc.cal_start,
      tdc.cal_swap,
      tdc.table_request,
      servo.acq_start,
      servo.acq_abort,
      servo.restart,
      slot.offset_arm,
      dma.error_clear
    })
);
