// Calibration checks: one whole table per event, fill, window and build rules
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
    input logic [abq_pkg::NUM_INPUTS-1:0] entry_bank,
    input logic fill_write,
    input logic tables_ready,
    input logic [abq_pkg::NUM_INPUTS-1:0] bank0_write,
    input logic [abq_pkg::NUM_INPUTS-1:0] bank1_write,
    input logic [abq_pkg::NUM_INPUTS-1:0] bank0_read,
    input logic [abq_pkg::NUM_INPUTS-1:0] bank1_read,
    input logic [abq_pkg::NUM_INPUTS-1:0] lookup_bank0_read,
    input logic [abq_pkg::NUM_INPUTS-1:0] lookup_bank1_read,
    input logic [abq_pkg::NUM_INPUTS-1:0][abq_pkg::TABLE_ADDR_W-1:0] table_waddr,
    input logic [abq_pkg::NUM_INPUTS-1:0][abq_pkg::TABLE_ADDR_W-1:0] table_raddr,
    input logic [abq_pkg::NUM_INPUTS-1:0] timed_valid,
    input abq_pkg::timed_event_t [abq_pkg::NUM_INPUTS-1:0] timed_event,
    input logic [abq_pkg::NUM_INPUTS-1:0] dead_time_drop,
    input logic [abq_pkg::NUM_INPUTS-1:0] front_busy,
    input logic [abq_pkg::NUM_INPUTS-1:0] input_busy,
    input logic window_request,
    input logic window_ack,
    input logic window_error,
    input logic cal_start,
    input logic cal_busy,
    input logic cal_done,
    input logic cal_done_pulse,
    input logic swap_now,
    input logic [abq_pkg::NUM_INPUTS-1:0] building,
    input logic [abq_pkg::NUM_INPUTS-1:0] sample_valid,
    input logic [abq_pkg::NUM_INPUTS-1:0][abq_pkg::CODE_W-1:0] sample_code,
    input logic [abq_pkg::NUM_INPUTS-1:0] build_write,
    input logic [abq_pkg::NUM_INPUTS-1:0][abq_pkg::TABLE_ADDR_W-1:0] build_addr,
    input logic [abq_pkg::NUM_INPUTS-1:0][abq_pkg::TABLE_W-1:0] build_data
);
  import abq_pkg::*;

  // A request may wait for the whole fill after reset
  localparam int unsigned ACK_BOUND = TABLE_DEPTH + 8;

  localparam int unsigned SINCE_RESET_MAX = ACK_BOUND + CAPTURE_DELAY;

  // A build reads 192 bins and writes three cycles behind the reads
  localparam int unsigned BUILD_CYCLES = TABLE_DEPTH + 3;

  logic window_outstanding;
  int unsigned cycles_since_reset;
  logic [NUM_INPUTS-1:0][TABLE_W-1:0] last_entry;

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

  // Properties that look back or ahead start one cycle after a reset,
  // because after a one-cycle reset $past() still returns the value from
  // before it. Those that look back over the lookup start once it has run
  // since the reset.
  logic out_of_reset;
  logic lookup_out_of_reset;

  assign out_of_reset = rst_n && cycles_since_reset != 0;
  assign lookup_out_of_reset = rst_n && cycles_since_reset >= LOOKUP_LATENCY;

  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_INPUTS; i++) begin
      if (build_write[i]) begin
        last_entry[i] <= build_data[i];
      end
    end
  end

  // Fill and readiness
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> (timed_valid == '0) && (dead_time_drop == '0)
                   && !window_ack && !tables_ready);

  a_ready_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset && tables_ready |=> tables_ready);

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

  // Run status
  a_done_pulse_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset && cal_done_pulse |=> !cal_done_pulse);

  a_done_pulse_rises :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset && cal_done_pulse |-> cal_done && $past(
      !cal_done
  ));

  a_start_clears_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset && cal_start |=> cal_busy && !cal_done);

  a_busy_or_done :
  assert property (@(posedge clk) disable iff (!rst_n) !(cal_busy && cal_done));

  // No swap while a shadow bank is written
  a_swap_after_build :
  assert property (@(posedge clk) disable iff (!rst_n) swap_now |-> building == '0);

  a_bank_stable_in_build :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset && (|building) |=> $stable(
      active_bank
  ));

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

    a_entry_of_read_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_of_reset && event_valid[i] |=> entry_bank[i] == $past(
        active_bank[i]
    ));

    a_lookup_one_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !(lookup_bank0_read[i] && lookup_bank1_read[i]));

    a_event_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
        lookup_out_of_reset && timed_valid[i] |-> $past(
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
                     bank0_write[i] && bank0_read[i] |-> table_waddr[i] != table_raddr[i]);

    a_same_address1 :
    assert property (@(posedge clk) disable iff (!rst_n)
                     bank1_write[i] && bank1_read[i] |-> table_waddr[i] != table_raddr[i]);

    // Histogram samples
    a_sample_code :
    assert property (@(posedge clk) disable iff (!rst_n)
                     sample_valid[i] |-> sample_code[i] <= CODE_W'(TAPS));

    // Table build: sequential, into the shadow bank, monotone
    a_build_in_build :
    assert property (@(posedge clk) disable iff (!rst_n) build_write[i] |-> building[i]);

    a_build_not_fill :
    assert property (@(posedge clk) disable iff (!rst_n) build_write[i] |-> !fill_write);

    a_build_shadow :
    assert property (@(posedge clk) disable iff (!rst_n) build_write[i]
                     |-> (active_bank[i] ? bank0_write[i] && !bank1_write[i] :
                          bank1_write[i] && !bank0_write[i]));

    a_build_write_port :
    assert property (@(posedge clk) disable iff (!rst_n) build_write[i]
                     |-> table_waddr[i] == build_addr[i]);

    a_build_entry_range :
    assert property (@(posedge clk) disable iff (!rst_n)
                     build_write[i] |-> build_data[i] <= TABLE_W'(TABLE_MAX));

    a_build_sequential :
    assert property (@(posedge clk) disable iff (!rst_n)
                     out_of_reset && build_write[i]
                     && build_addr[i] != TABLE_ADDR_W'(TABLE_DEPTH - 1)
                     |=> build_write[i] && build_addr[i] == $past(
        build_addr[i]
    ) + 1'b1);

    a_build_starts_at_zero :
    assert property (@(posedge clk) disable iff (!rst_n) out_of_reset && build_write[i] && !$past(
        build_write[i]
    ) |-> build_addr[i] == '0);

    a_build_monotone :
    assert property (@(posedge clk) disable iff (!rst_n)
                     build_write[i] && build_addr[i] != '0 |-> build_data[i] >= last_entry[i]);

    a_build_ends :
    assert property (@(posedge clk) disable iff (!rst_n) out_of_reset && $rose(
        building[i]
    ) |-> ##[1:BUILD_CYCLES] !building[i]);

    // Outputs
    a_valid_or_drop :
    assert property (@(posedge clk) disable iff (!rst_n) !(timed_valid[i] && dead_time_drop[i]));

    a_output_floor :
    assert property (@(posedge clk) disable iff (!rst_n)
                     out_of_reset && (timed_valid[i] || dead_time_drop[i])
                     |=> !(timed_valid[i] || dead_time_drop[i]));

    // Skew guard: an event anywhere in the front end or the lookup keeps
    // its input busy in the next cycle
    a_busy_front :
    assert property (@(posedge clk) disable iff (!rst_n)
                     out_of_reset && (front_busy[i] || event_valid[i]) |=> input_busy[i]);

    a_busy_lookup :
    assert property (@(posedge clk) disable iff (!rst_n)
                     out_of_reset && event_valid[i] |=> input_busy[i] [* LOOKUP_LATENCY]);

    a_busy_output :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_of_reset && timed_valid[i] |=> input_busy[i]);

    a_output_from_event :
    assert property (@(posedge clk) disable iff (!rst_n)
                     lookup_out_of_reset && (timed_valid[i] || dead_time_drop[i]) |-> $past(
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
    .entry_bank       (entry_bank),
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
    .front_busy       (front_busy),
    .input_busy       (input_busy),
    .window_request   (window_request),
    .window_ack       (window_ack),
    .window_error     (window_error),
    .cal_start        (ctl.cal_start),
    .cal_busy         (ctl.cal_busy),
    .cal_done         (ctl.cal_done),
    .cal_done_pulse   (ctl.cal_done_pulse),
    .swap_now         (swap_now),
    .building         (building),
    .sample_valid     (sample_valid),
    .sample_code      (sample_code),
    .build_write      (build_write),
    .build_addr       (build_addr),
    .build_data       (build_data)
);
