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

    // Idle as firmware reads it
    input logic run,
    input logic dma_idle,
    input logic dma_unit_idle,
    input logic sift_busy,
    input logic sift_run_seen,
    input logic dma_error,

    // Decoy table window
    input logic decoy_enable,
    input logic decoy_counting,
    input logic decoy_table_waiting,

    // Second pilot
    input logic pilot_select,
    input logic pilot_active,
    input logic pilot_active_load,
    input logic switch_refused,
    input logic switch_refused_pulse,
    input logic select_to_servo,
    input logic protect,
    input logic protect_to_servo,
    input logic switch_write,
    input logic switch_request,

    // Self-clearing commands
    input logic [PULSES-1:0] pulses
);

  // Properties that look back or ahead start one cycle after a reset
  logic out_of_reset;

  abq_chk_reset u_reset (
      .clk         (clk),
      .rst_n       (rst_n),
      .out_of_reset(out_of_reset)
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
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset && psel && !pready |=> psel && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ));

  enable_only_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset && psel && !penable |=> penable);

  // Interrupt follows the masked causes by one cycle
  irq_is_masked_or :
  assert property (@(posedge clk) rst_n |=> irq == $past(|(irq_cause & irq_mask)));

  // IDLE reads 1 only with the DMA idle, the sifting unit empty and, with
  // RUN = 0, no record of the run left ahead of the DMA
  idle_needs_dma :
  assert property (@(posedge clk) disable iff (!rst_n) dma_idle |-> dma_unit_idle);

  idle_needs_sift_empty :
  assert property (@(posedge clk) disable iff (!rst_n) dma_idle |-> !sift_busy);

  idle_not_while_run_drains :
  assert property (@(posedge clk) disable iff (!rst_n)
      !run && !dma_error && sift_run_seen |-> !dma_idle);

  // DECOY_TBL_DATA is refused in the transfer's second cycle while ENABLE as
  // written is set or was set in the cycle before, or COUNTING is set, and
  // is otherwise served in its fourth cycle
  logic decoy_enable_last;
  logic decoy_table_setup;
  logic decoy_table_refused;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decoy_enable_last <= 1'b0;
    end else begin
      decoy_enable_last <= decoy_enable;
    end
  end

  assign decoy_table_setup   = psel && !penable && paddr == abq_pkg::REG_DECOY_TBL_DATA;
  assign decoy_table_refused = decoy_enable || decoy_enable_last || decoy_counting;

  decoy_table_refusal :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset && decoy_table_setup && decoy_table_refused |=> pready && pslverr);

  decoy_table_service :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset && decoy_table_setup && !decoy_table_refused
      |=> !pready ##1 !pready ##1 pready && !pslverr);

  // No commit of ENABLE = 1 reaches the decoy counters under an access
  decoy_table_not_counting :
  assert property (@(posedge clk) disable iff (!rst_n) decoy_table_waiting |-> !decoy_counting);

  // SELECT follows the servo's load, whatever the bus writes
  select_takes_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset && pilot_active_load |=> pilot_select == $past(
      pilot_active
  ));

  // SWITCH_REFUSED is set by the servo and stays set until cleared
  refused_set_by_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset && switch_refused_pulse |=> switch_refused);

  refused_rises_only_on_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      !switch_refused ##1 switch_refused && out_of_reset |-> $past(
      switch_refused_pulse
  ));

  // The servo sees PILOT_SEL one cycle after the register, and the SWITCH
  // request two cycles after the write that makes it
  select_to_servo_follows :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> select_to_servo == $past(
      pilot_select
  ) && protect_to_servo == $past(
      protect
  ));

  switch_request_follows_write :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      rst_n, 2
  ) |-> switch_request == $past(
      switch_write, 2
  ));

  // Commands last one cycle
  for (genvar i = 0; i < PULSES; i++) begin : g_pulse
    pulse_one_cycle :
    assert property (@(posedge clk) rst_n && pulses[i] |=> !pulses[i]);
  end

endmodule

bind abq_csr abq_csr_chk #(
    .PULSES(10)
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
    .dma_idle(dma_idle),
    .dma_unit_idle(dma.idle),
    .sift_busy(sift.busy),
    .sift_run_seen(sift.run_seen),
    .dma_error(dma.error),
    .decoy_enable(slot.decoy.enable),
    .decoy_counting(slot.decoy_enable),
    .decoy_table_waiting(u_decoy.table_waiting),
    .pilot_select(u_servo.pilot_select),
    .pilot_active(servo.pilot_active),
    .pilot_active_load(servo.pilot_active_load),
    .switch_refused(u_servo.switch_refused),
    .switch_refused_pulse(servo.switch_refused_pulse),
    .select_to_servo(servo.pilot_select),
    .protect(u_servo.protect),
    .protect_to_servo(servo.protect),
    .switch_write(u_servo.switch_write),
    .switch_request(servo.switch_request),
    .pulses({
      tdc.preload_load,
      tdc.cal_start,
      tdc.cal_swap,
      tdc.table_request,
      servo.acq_start,
      servo.acq_abort,
      servo.restart,
      servo.switch_request,
      slot.offset_arm,
      dma.error_clear
    })
);
