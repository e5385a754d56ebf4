// Cover points of frame-sync acquisition, slips and reacquisition
module abq_fsync_cover
  import abq_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              all_offsets,
    input logic              locked,
    input logic              lock_pulse,
    input logic              miss_pulse,
    input logic              slip_pulse,
    input logic              arm,
    input logic [SLOT_W-1:0] offset,
    input logic [SLOT_W-1:0] offset_active,
    input logic [SLOT_W-1:0] last_offset,
    input logic              verdict_valid,
    input logic [       1:0] verdict_kind
);

  typedef enum logic [1:0] {
    EVENT_LOCK,
    EVENT_RELOCK,
    EVENT_MISS,
    EVENT_SLIP
  } event_e;

  covergroup fsync_cg with function sample (event_e what, logic mode);
    cp_event: coverpoint what {
      bins lock = {EVENT_LOCK};
      bins relock = {EVENT_RELOCK};
      bins miss = {EVENT_MISS};
      bins slip = {EVENT_SLIP};
    }
    cp_mode: coverpoint mode {
      bins pilot_aligned = {1'b0};
      bins all_offsets = {1'b1};
    }
  endgroup

  covergroup slip_cg with function sample (logic later, logic across);
    cp_direction: coverpoint later {
      bins earlier = {1'b0};
      bins later = {1'b1};
    }
    cp_boundary: coverpoint {later, across} {
      bins down_from_zero = {2'b01};
      bins up_from_last = {2'b11};
    }
  endgroup

  // The bad window that drops LOCKED has its own bin
  covergroup verdict_cg with function sample (logic [1:0] kind, logic lock_kept);
    cp_verdict: coverpoint {kind, lock_kept} {
      bins good = {{VERDICT_GOOD, 1'b1}};
      bins bad = {{VERDICT_BAD, 1'b1}};
      bins bad_lock_lost = {{VERDICT_BAD, 1'b0}};
      bins slip = {{VERDICT_SLIP, 1'b1}};
    }
  endgroup

  fsync_cg events = new();
  slip_cg slips = new();
  verdict_cg verdicts = new();

  logic lost_once;
  logic locked_q;
  logic slip_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lost_once <= 1'b0;
      locked_q <= 1'b0;
      slip_pending <= 1'b0;
    end else begin
      locked_q <= locked;

      if (lock_pulse) events.sample(lost_once ? EVENT_RELOCK : EVENT_LOCK, all_offsets);
      if (miss_pulse) events.sample(EVENT_MISS, all_offsets);
      if (slip_pulse) events.sample(EVENT_SLIP, all_offsets);
      if (verdict_valid) verdicts.sample(verdict_kind, locked);

      if (lock_pulse) lost_once <= 1'b0;
      else if (locked_q && !locked) lost_once <= 1'b1;

      // The slip's offset is armed in the same cycle or soon after
      if (arm && (slip_pulse || slip_pending)) begin
        if (offset_active == last_offset) slips.sample(offset == '0, offset == '0);
        else slips.sample(offset == SLOT_W'(offset_active + 1'b1), offset == last_offset);
        slip_pending <= 1'b0;
      end else if (slip_pulse) begin
        slip_pending <= 1'b1;
      end
    end
  end

endmodule

bind abq_frame_sync abq_fsync_cover u_fsync_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .all_offsets  (ctl.fs_all_offsets),
    .locked       (ctl.fs_locked),
    .lock_pulse   (ctl.fs_lock_pulse),
    .miss_pulse   (ctl.fs_miss_pulse),
    .slip_pulse   (ctl.fs_slip_pulse),
    .arm          (offset.arm),
    .offset       (offset.offset),
    .offset_active(offset.offset_active),
    .last_offset  ({len_pilots_m1, 8'hFF}),
    .verdict_valid(verdict.valid),
    .verdict_kind (verdict.verdict)
);
