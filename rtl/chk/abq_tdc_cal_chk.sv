// Calibration checks: one whole table per event, fill and window rules
module abq_tdc_cal_chk #(
    parameter int unsigned LOOKUP_LATENCY = 5,
    parameter int unsigned CAPTURE_DELAY  = 9
) (
    input logic clk,
    input logic rst_n,
    input abq_pkg::coarse_t count,
    input abq_pkg::coarse_t capture_coarse,
    input logic [abq_pkg::NUM_INPUTS-1:0] event_valid,
    input abq_pkg::raw_event_t [abq_pkg::NUM_INPUTS-1:0] event_hit,
    input logic [abq_pkg::NUM_INPUTS-1:0] active_bank,
    input logic fill_write,
    input logic tables_ready,
    input logic [abq_pkg::NUM_INPUTS-1:0] bank0_write,
    input logic [abq_pkg::NUM_INPUTS-1:0] bank1_write,
    input logic [abq_pkg::NUM_INPUTS-1:0] bank0_read,
    input logic [abq_pkg::NUM_INPUTS-1:0] bank1_read,
    input logic [abq_pkg::NUM_INPUTS-1:0] lookup_bank0_read,
    input logic [abq_pkg::NUM_INPUTS-1:0] lookup_bank1_read,
    input logic [abq_pkg::TABLE_ADDR_W-1:0] table_waddr,
    input logic [abq_pkg::NUM_INPUTS-1:0][abq_pkg::TABLE_ADDR_W-1:0] table_raddr,
    input logic [abq_pkg::NUM_INPUTS-1:0] timed_valid,
    input abq_pkg::timed_event_t [abq_pkg::NUM_INPUTS-1:0] timed_event,
    input logic [abq_pkg::NUM_INPUTS-1:0] dead_time_drop,
    input logic window_request,
    input logic window_ack,
    input logic window_error
);
  import abq_pkg::*;

  // A request may wait for the whole fill after reset
  localparam int unsigned ACK_BOUND = TABLE_DEPTH + 8;

  localparam int unsigned SINCE_RESET_MAX = ACK_BOUND + CAPTURE_DELAY;

  logic window_outstanding;
  int unsigned cycles_since_reset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_outstanding <= 1'b0;
      cycles_since_reset <= 0;
    end else begin
      if (window_request) begin
        window_outstanding <= 1'b1;
      end else if (window_ack) begin
        window_outstanding <= 1'b0;
      end
      if (cycles_since_reset < SINCE_RESET_MAX) begin
        cycles_since_reset <= cycles_since_reset + 1;
      end
    end
  end

  // Fill and readiness
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> (timed_valid == '0) && (dead_time_drop == '0)
                   && !window_ack && !tables_ready);

  a_ready_holds :
  assert property (@(posedge clk) disable iff (!rst_n) tables_ready |=> tables_ready);

  a_no_event_before_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (|event_valid) |-> tables_ready);

  a_fill_before_ready :
  assert property (@(posedge clk) disable iff (!rst_n) fill_write |-> !tables_ready);

  a_ready_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cycles_since_reset >= TABLE_DEPTH |-> tables_ready);

  // Register window
  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n)
                   window_request |-> !window_outstanding || window_ack);

  a_ack_answers :
  assert property (@(posedge clk) disable iff (!rst_n)
                   window_request |-> ##[1:ACK_BOUND] window_ack);

  a_ack_requested :
  assert property (@(posedge clk) disable iff (!rst_n) window_ack |-> window_outstanding);

  a_error_with_ack :
  assert property (@(posedge clk) disable iff (!rst_n) window_error |-> window_ack);

  // Capture count
  a_capture_count :
  assert property (@(posedge clk) disable iff (!rst_n) cycles_since_reset >= CAPTURE_DELAY
                   |-> capture_coarse == $past(
      count, CAPTURE_DELAY
  ));

  for (genvar i = 0; i < NUM_INPUTS; i++) begin : g_input
    // One whole table per event
    a_event_reads_active :
    assert property (@(posedge clk) disable iff (!rst_n) event_valid[i]
                     |-> (active_bank[i] ? lookup_bank1_read[i] : lookup_bank0_read[i])
                     && (table_raddr[i] == ((event_hit[i].code == '0) ? '0 :
                         TABLE_ADDR_W'(event_hit[i].code - 1'b1))));

    a_lookup_one_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !(lookup_bank0_read[i] && lookup_bank1_read[i]));

    a_event_bank :
    assert property (@(posedge clk) disable iff (!rst_n) timed_valid[i] |-> $past(
        event_valid[i], LOOKUP_LATENCY
    ) && (timed_event[i].bank == $past(
        active_bank[i], LOOKUP_LATENCY
    )));

    a_no_write_under_read0 :
    assert property (@(posedge clk) disable iff (!rst_n) !(bank0_write[i] && lookup_bank0_read[i]));

    a_no_write_under_read1 :
    assert property (@(posedge clk) disable iff (!rst_n) !(bank1_write[i] && lookup_bank1_read[i]));

    a_window_shadow0 :
    assert property (@(posedge clk) disable iff (!rst_n)
                     bank0_write[i] && tables_ready |-> active_bank[i]);

    a_window_shadow1 :
    assert property (@(posedge clk) disable iff (!rst_n)
                     bank1_write[i] && tables_ready |-> !active_bank[i]);

    a_same_address0 :
    assert property (@(posedge clk) disable iff (!rst_n)
                     bank0_write[i] && bank0_read[i] |-> table_waddr != table_raddr[i]);

    a_same_address1 :
    assert property (@(posedge clk) disable iff (!rst_n)
                     bank1_write[i] && bank1_read[i] |-> table_waddr != table_raddr[i]);

    // Outputs
    a_valid_or_drop :
    assert property (@(posedge clk) disable iff (!rst_n) !(timed_valid[i] && dead_time_drop[i]));

    a_output_floor :
    assert property (@(posedge clk) disable iff (!rst_n)
                     timed_valid[i] || dead_time_drop[i]
                     |=> !(timed_valid[i] || dead_time_drop[i]));

    a_output_from_event :
    assert property (@(posedge clk) disable iff (!rst_n)
                     timed_valid[i] || dead_time_drop[i] |-> $past(
        event_valid[i], LOOKUP_LATENCY
    ));
  end

endmodule

bind abq_tdc_cal abq_tdc_cal_chk #(
    .LOOKUP_LATENCY(LOOKUP_LATENCY),
    .CAPTURE_DELAY (CAPTURE_DELAY)
) u_tdc_cal_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .count            (count),
    .capture_coarse   (capture_coarse),
    .event_valid      (event_valid),
    .event_hit        (event_hit),
    .active_bank      (active_bank),
    .fill_write       (fill_write),
    .tables_ready     (tables_ready),
    .bank0_write      (bank0_write),
    .bank1_write      (bank1_write),
    .bank0_read       (bank0_read),
    .bank1_read       (bank1_read),
    .lookup_bank0_read(lookup_bank0_read),
    .lookup_bank1_read(lookup_bank1_read),
    .table_waddr      (table_waddr),
    .table_raddr      (table_raddr),
    .timed_valid      (timed_valid),
    .timed_event      (timed_event),
    .dead_time_drop   (dead_time_drop),
    .window_request   (window_request),
    .window_ack       (window_ack),
    .window_error     (window_error)
);
