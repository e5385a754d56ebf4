// Assertions on the stats unit: update queues, the snapshot sequence and
// the residual window
module abq_stats_chk #(
    parameter int unsigned COUNT_W = 32
) (
    input logic clk,
    input logic rst_n,

    input logic [abq_pkg::NUM_DATA_INPUTS-1:0] drop_record,
    input logic [abq_pkg::NUM_DATA_INPUTS-1:0] frozen_pending,

    // Snapshot
    input logic take,
    input logic take_q,
    input logic draining,
    input logic active_bank,
    input logic snapshot_pulse,
    input logic [abq_pkg::NUM_DATA_INPUTS-1:0][COUNT_W-1:0] count_live,
    input logic [abq_pkg::NUM_DATA_INPUTS-1:0][COUNT_W-1:0] gated_live,
    input logic [abq_pkg::NUM_DATA_INPUTS-1:0][COUNT_W-1:0] count_snap,
    input logic [abq_pkg::NUM_DATA_INPUTS-1:0][COUNT_W-1:0] gated_snap,
    input logic [COUNT_W-1:0] slips_snap,
    input logic [COUNT_W-1:0] lock_losses_snap,
    input logic [abq_pkg::NUM_PILOTS-1:0][COUNT_W-1:0] pilots_live,
    input logic [abq_pkg::NUM_PILOTS-1:0][COUNT_W-1:0] pilots_snap,

    // Window
    input logic window_read,
    input logic resid_request,
    input logic resid_ack,
    input logic window_idle
);
  import abq_pkg::*;

  logic [(2*NUM_DATA_INPUTS+2+NUM_PILOTS)*COUNT_W-1:0] snapshot_registers;
  logic out_of_reset;
  logic previous_take_q;
  logic previous_draining;
  logic previous_window_idle;
  logic [NUM_DATA_INPUTS-1:0][COUNT_W-1:0] previous_count_live;
  logic [NUM_DATA_INPUTS-1:0][COUNT_W-1:0] previous_gated_live;
  logic [NUM_PILOTS-1:0][COUNT_W-1:0] previous_pilots_live;

  assign snapshot_registers = {count_snap, gated_snap, slips_snap, lock_losses_snap, pilots_snap};

  // Properties that look back start one cycle after a reset
  abq_chk_reset u_reset (
      .clk         (clk),
      .rst_n       (rst_n),
      .out_of_reset(out_of_reset)
  );

  always_ff @(posedge clk) begin
    previous_take_q <= take_q;
    previous_draining <= draining;
    previous_window_idle <= window_idle;
    previous_count_live <= count_live;
    previous_gated_live <= gated_live;
    previous_pilots_live <= pilots_live;
  end

  // Lost updates fit the one-bit step of the drop counter
  one_drop_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(drop_record))
  else $error("stats: histogram drops on several inputs in one cycle");

  for (genvar i = 0; i < NUM_DATA_INPUTS; i++) begin : g_input
    gated_within_count :
    assert property (@(posedge clk) disable iff (!rst_n) gated_live[i] <= count_live[i]
        && gated_snap[i] <= count_snap[i])
    else $error("stats: gated count of input %0d above its count", i);

    live_count_rises :
    assert property (@(posedge clk) disable iff (!rst_n) out_of_reset && !previous_take_q |->
        count_live[i] >= previous_count_live[i] && gated_live[i] >= previous_gated_live[i])
    else $error("stats: live count of input %0d fell without a snapshot", i);
  end

  for (genvar p = 0; p < NUM_PILOTS; p++) begin : g_pilot
    live_pilots_rise :
    assert property (@(posedge clk) disable iff (!rst_n) out_of_reset && !previous_take_q |->
        pilots_live[p] >= previous_pilots_live[p])
    else $error("stats: live pilot count %0d fell without a snapshot", p);
  end

  // The bank cleared at a snapshot owes no update, so a bin valid bit taken
  // with a read is still right at its write
  clear_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) take_q |-> frozen_pending == '0)
  else $error("stats: bank cleared while updates are queued for it");

  // The frozen bank is complete before the next swap and before any read
  take_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !draining && !take_q
      && frozen_pending == '0)
  else $error("stats: snapshot taken while the frozen bank drains");

  window_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n) window_read |-> frozen_pending == '0)
  else $error("stats: window read while updates are owed to the frozen bank");

  swap_follows_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset && take_q |=> active_bank != $past(
      active_bank
  ))
  else $error("stats: banks did not swap at the snapshot");

  bank_only_at_take :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset && !take_q |=> $stable(
      active_bank
  ))
  else $error("stats: banks swapped without a snapshot");

  snapshot_registers_hold :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset && !take_q |=> $stable(
      snapshot_registers
  ))
  else $error("stats: snapshot registers changed without a snapshot");

  pulse_after_take :
  assert property (@(posedge clk) disable iff (!rst_n) snapshot_pulse |-> !draining
      && previous_draining)
  else $error("stats: snapshot pulse without a drain");

  // Window handshake: one request at a time, one answer each
  request_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) resid_request |-> window_idle)
  else $error("stats: residual request while one is outstanding");

  ack_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) resid_ack |-> window_idle
      && !previous_window_idle)
  else $error("stats: residual answer without a request");

endmodule

bind abq_stats abq_stats_chk #(
    .COUNT_W(COUNT_W)
) u_abq_stats_chk (
    .clk(clk),
    .rst_n(rst_n),
    .drop_record(drop_record),
    .frozen_pending(frozen_pending),
    .take(take),
    .take_q(take_q),
    .draining(draining),
    .active_bank(active_bank),
    .snapshot_pulse(snapshot_pulse),
    .count_live(count_live),
    .gated_live(gated_live),
    .count_snap(count_snap),
    .gated_snap(gated_snap),
    .slips_snap(slips_snap),
    .lock_losses_snap(lock_losses_snap),
    .pilots_live(pilots_live),
    .pilots_snap(pilots_snap),
    .window_read(window_read),
    .resid_request(ctl.resid_request),
    .resid_ack(resid_ack),
    .window_idle(window_state == WINDOW_IDLE)
);
