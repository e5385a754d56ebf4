// Slot map. Two lanes of detections and the watermark are each mapped onto
// the slot grid of the two newest epochs, then the frame stage places them
// in frames and adds frame-start records, and the output stage sets flags
// and packs record words. Lane events reach epoch selection four cycles
// after their lane cycle, so epoch 0, published two cycles after its pilot,
// already covers the cycle before the pilot's. Detections tied with the
// pilot sit up to four lane cycles ahead of it, and the lanes look for
// epoch 0 again four cycles after selection, which reaches five lane cycles
// back. A later epoch, published four cycles after the watermark crossed
// half a pilot period, is first used for the cycle after that crossing.
// Records come out twelve cycles after their lane cycle, plus one cycle for
// every frame start the merge has not yet made up for.
module abq_slot_map (
    input logic clk,
    input logic rst_n,

    abq_lane_if.slot      lanes,
    abq_epoch_if.slot     epoch,
    abq_slot_ctl_if.slot  ctl,
    abq_offset_if.slot    offset,
    abq_record_if.slot    rec,
    abq_bg_sample_if.slot bg,
    abq_residual_if.slot  resid
);
  import abq_pkg::*;
  import abq_slot_pkg::*;

  localparam int unsigned DELAY = 3;
  localparam int unsigned TAG_W = $bits(det_tag_t);
  localparam int unsigned SIDE_W = $bits(servo_info_t) + 1;

  // Hold requests not yet seen in the queue count: a cycle with ready low
  // empties the lane cycle after it, which reaches the queue ten cycles
  // after the request and the count one cycle later
  localparam int unsigned HOLD_FLIGHT = 10;

  // Lane inputs, registered
  logic [LANES-1:0] lane_valid;
  lane_event_t [LANES-1:0] lane_event;
  logic watermark_valid;
  time_t watermark;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_valid <= '0;
      watermark_valid <= 1'b0;
    end else begin
      lane_valid <= lanes.valid;
      watermark_valid <= 1'b1;
    end
    lane_event <= lanes.lane;
    watermark  <= lanes.watermark;
  end

  // Pilot events make no record; the detections close up on lane 0
  logic [LANES-1:0] detection;
  logic [DELAY-1:0][LANES-1:0] det_valid;
  logic [DELAY-1:0][LANES-1:0][TIME_W-1:0] det_time;
  logic [DELAY-1:0][LANES-1:0][TAG_W-1:0] det_tag;
  logic [DELAY-1:0] mark_valid;
  time_t [DELAY-1:0] mark_time;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      detection[lane] = lane_valid[lane] && lane_event[lane].input_id != INPUT_W'(PILOT_INPUT)
          && lane_event[lane].input_id != INPUT_W'(PILOT_B_INPUT);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      det_valid  <= '0;
      mark_valid <= '0;
    end else begin
      det_valid[0]  <= {&detection, |detection};
      mark_valid[0] <= watermark_valid;
      for (int stage = 1; stage < DELAY; stage++) begin
        det_valid[stage]  <= det_valid[stage-1];
        mark_valid[stage] <= mark_valid[stage-1];
      end
    end
    det_time[0][0] <= detection[0] ? lane_event[0].time_stamp : lane_event[1].time_stamp;
    det_tag[0][0] <= detection[0] ?
        {lane_event[0].input_id, lane_event[0].code, lane_event[0].gap} :
        {lane_event[1].input_id, lane_event[1].code, lane_event[1].gap};
    det_time[0][1] <= lane_event[1].time_stamp;
    det_tag[0][1] <= {lane_event[1].input_id, lane_event[1].code, lane_event[1].gap};
    mark_time[0] <= watermark;
    for (int stage = 1; stage < DELAY; stage++) begin
      det_time[stage]  <= det_time[stage-1];
      det_tag[stage]   <= det_tag[stage-1];
      mark_time[stage] <= mark_time[stage-1];
    end
  end

  // The two newest epochs; a restart drops both
  logic new_valid;
  logic old_valid;
  held_epoch_t held_new;
  // The older epoch is only mapped against, never copied into records
  /* verilator lint_off UNUSEDSIGNAL */
  held_epoch_t held_old;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PILOT_INDEX_W-1:0] index_step;
  logic [SERIAL_W-1:0] serial_next;
  servo_info_t info_newest;

  // Serial numbers count epochs past the 256 wrap of the pilot index
  assign index_step  = epoch.bundle.pilot_index - held_new.pilot_index;
  assign serial_next = new_valid ? held_new.serial + SERIAL_W'(index_step) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      new_valid <= 1'b0;
      old_valid <= 1'b0;
    end else if (epoch.restart) begin
      new_valid <= 1'b0;
      old_valid <= 1'b0;
    end else if (epoch.publish) begin
      new_valid <= 1'b1;
      old_valid <= new_valid;
    end
    if (epoch.publish && !epoch.restart) begin
      held_old <= held_new;
      held_new.epoch <= epoch.bundle.epoch;
      held_new.recip <= epoch.bundle.recip;
      held_new.serial <= serial_next;
      held_new.pilot_index <= epoch.bundle.pilot_index;
      held_new.info.state <= epoch.bundle.state;
      held_new.info.dco_word <= epoch.bundle.dco_word;
      held_new.info.phase_error <= epoch.bundle.phase_error;
      held_new.info.pilot_b <= epoch.bundle.pilot_b;
    end
  end

  always_comb begin
    if (new_valid) begin
      info_newest = held_new.info;
    end else begin
      info_newest = '{state: SERVO_IDLE, dco_word: '0, phase_error: '0, pilot_b: 1'b0};
    end
  end

  // Snapshot of the epochs for the cycle after selection
  epoch_pair_t pair;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pair.new_valid <= 1'b0;
      pair.old_valid <= 1'b0;
    end else begin
      pair.new_valid <= new_valid;
      pair.old_valid <= old_valid;
    end
    pair.new_recip  <= held_new.recip;
    pair.old_recip  <= held_old.recip;
    pair.new_serial <= held_new.serial;
    pair.old_serial <= held_old.serial;
    pair.new_state  <= held_new.info.state;
    pair.old_state  <= held_old.info.state;
  end

  // Mapping: two detection lanes and the watermark, which also carries the
  // servo state and the restart mark of its stream cycle
  logic [LANES-1:0] mapped_valid;
  pos_t [LANES-1:0] mapped_pos;
  logic [LANES-1:0][PHASE_W-1:0] mapped_phase;
  logic [LANES-1:0] mapped_covered;
  logic [LANES-1:0] mapped_unlocked;
  logic [LANES-1:0] mapped_tie;
  logic [LANES-1:0][TAG_W-1:0] mapped_tag;
  logic mark_out_valid;
  pos_t mark_pos;
  logic mark_covered;
  logic [SIDE_W-1:0] mark_side;

  // Epoch 0 for times that went to selection before it was held, and its
  // servo state for the stream cycle of such a time
  first_epoch_t first;
  servo_info_t first_info;

  assign first = '{
          valid: new_valid && !old_valid,
          epoch: held_new.epoch,
          state: held_new.info.state
      };

  always_ff @(posedge clk) begin
    first_info <= held_new.info;
  end

  abq_slot_lane #(
      .COUNT(LANES),
      .TAG_W(TAG_W)
  ) u_lanes (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (det_valid[DELAY-1]),
      .in_time     (det_time[DELAY-1]),
      .in_tag      (det_tag[DELAY-1]),
      .epoch_new   (held_new.epoch),
      .epoch_old   (held_old.epoch),
      .restart     (epoch.restart),
      .pair        (pair),
      .first       (first),
      .out_valid   (mapped_valid),
      .out_pos     (mapped_pos),
      .out_phase   (mapped_phase),
      .out_covered (mapped_covered),
      .out_unlocked(mapped_unlocked),
      .out_tie     (mapped_tie),
      .out_tag     (mapped_tag)
  );

  // The watermark needs only its position
  /* verilator lint_off UNUSEDSIGNAL */
  logic mark_unused_unlocked;
  logic [PHASE_W-1:0] mark_unused_phase;
  logic mark_unused_tie;
  /* verilator lint_on UNUSEDSIGNAL */

  abq_slot_lane #(
      .COUNT(1),
      .TAG_W(SIDE_W)
  ) u_mark (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (mark_valid[DELAY-1]),
      .in_time     (mark_time[DELAY-1]),
      .in_tag      ({epoch.restart, info_newest}),
      .epoch_new   (held_new.epoch),
      .epoch_old   (held_old.epoch),
      .restart     (epoch.restart),
      .pair        (pair),
      .first       (first),
      .out_valid   (mark_out_valid),
      .out_pos     (mark_pos),
      .out_phase   (mark_unused_phase),
      .out_covered (mark_covered),
      .out_unlocked(mark_unused_unlocked),
      .out_tie     (mark_unused_tie),
      .out_tag     (mark_side)
  );

  // Mapped stream cycle
  entry_t entry;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      entry.rec[lane].valid = mapped_valid[lane];
      entry.rec[lane].pos = mapped_pos[lane];
      entry.rec[lane].phase = mapped_phase[lane];
      entry.rec[lane].covered = mapped_covered[lane];
      entry.rec[lane].unlocked = mapped_unlocked[lane];
      entry.rec[lane].tag = mapped_tag[lane];
    end
    entry.info   = |(mapped_valid & mapped_tie) ? first_info : mark_side[SIDE_W-2:0];
    entry.rebase = mark_out_valid && mark_side[SIDE_W-1];
  end

  // Frames
  frame_cfg_t shadow;
  placed_cycle_t placed;
  pos_t map_zero;
  len_t map_len;
  logic [$clog2(QUEUE_DEPTH+1)-1:0] queue_count;

  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic queue_overflow;
  len_t placed_len;
  /* verilator lint_on UNUSEDSIGNAL */

  assign placed_len = frame_len(placed.cfg.len_pilots_m1);

  assign shadow = '{
          len_pilots_m1: ctl.len_pilots_m1,
          marker_len: ctl.marker_len,
          gate_start: ctl.gate_start,
          gate_end: ctl.gate_end,
          ap_window: ctl.ap_window,
          sift: ctl.sift,
          decoy: ctl.decoy
      };

  abq_frame_track u_frame (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_entry      (entry),
      .in_w_valid    (mark_out_valid && mark_covered),
      .in_w_pos      (mark_pos),
      .run           (ctl.run),
      .shadow        (shadow),
      .config_write  (ctl.config_write || ctl.decoy_write),
      .arm_ctl       (ctl.offset_arm),
      .offset_ctl    (ctl.offset),
      .arm_sync      (offset.arm),
      .offset_sync   (offset.offset),
      .out           (placed),
      .map_zero      (map_zero),
      .map_len       (map_len),
      .queue_count   (queue_count),
      .queue_overflow(queue_overflow),
      .frame_number  (ctl.frame_number),
      .offset_active (ctl.offset_active),
      .offset_pending(ctl.offset_pending),
      .applied       (offset.applied)
  );

  assign offset.offset_active = ctl.offset_active;

  // Output state for the register file, from the output stage's flops
  assign ctl.run_state = rec.run;
  assign ctl.decoy_enable = rec.decoy_cfg.enable;

  // Merge hold: one cycle at a time while the queue holds more late stream
  // cycles than the holds already on their way will absorb. A cycle pushed
  // last cycle is on time, so only the rest of the queue counts.
  logic ready;
  logic pushed;
  logic [HOLD_FLIGHT-1:0] hold_history;
  logic [$clog2(HOLD_FLIGHT+2)-1:0] holds_in_flight;
  logic [$clog2(QUEUE_DEPTH+1)-1:0] queue_late;

  assign queue_late = queue_count - $bits(queue_late)'(pushed && queue_count != '0);

  always_comb begin
    holds_in_flight = $bits(holds_in_flight)'(!ready);
    for (int cycle = 0; cycle < HOLD_FLIGHT; cycle++) begin
      holds_in_flight += $bits(holds_in_flight)'(hold_history[cycle]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready <= 1'b1;
      pushed <= 1'b0;
      hold_history <= '0;
    end else begin
      ready <= !ready || $bits(holds_in_flight)'(queue_late) <= holds_in_flight;
      pushed <= entry.rec[0].valid || entry.rebase;
      hold_history <= {hold_history[HOLD_FLIGHT-2:0], !ready};
    end
  end

  assign lanes.ready = ready;

  abq_slot_out u_out (
      .clk     (clk),
      .rst_n   (rst_n),
      .run     (ctl.run),
      .placed  (placed),
      .map_zero(map_zero),
      .map_len (map_len),
      .rec     (rec),
      .bg      (bg),
      .resid   (resid)
  );

endmodule
