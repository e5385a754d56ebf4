// Checker of the slot map: merge hold, record order and pairing, the
// frame counter, the skid queue, epoch coverage and the frame marks
module abq_slot_map_chk (
    input logic clk,
    input logic rst_n,

    input logic ready,
    input logic run,
    input logic [abq_pkg::LANES-1:0] rec_valid,
    input abq_pkg::record_t [abq_pkg::LANES-1:0] rec_word,
    input logic [abq_pkg::LANES-1:0][abq_pkg::SLOT_W-1:0] rec_mapped_slot,
    input logic rec_frame_start,
    input logic [abq_pkg::LANES-1:0] rec_covered,
    input abq_pkg::sift_cfg_t rec_sift_cfg,
    input logic rec_run,
    input logic rec_restart,
    input logic rec_reconfig,
    input abq_pkg::decoy_cfg_t rec_decoy_cfg,
    input abq_pkg::decoy_cfg_t ctl_decoy,
    input logic ctl_decoy_write,
    input abq_slot_pkg::len_t placed_len,
    input logic [abq_pkg::FRAME_W-1:0] frame_number,
    input logic queue_overflow,

    // Epoch selection
    input logic [abq_pkg::LANES-1:0] select_valid,
    input logic [abq_pkg::LANES-1:0][abq_pkg::TIME_W-1:0] select_time,
    input logic new_valid,
    input logic old_valid,
    input abq_pkg::time_t new_epoch,
    input abq_pkg::time_t old_epoch,
    input logic epoch_publish,
    input logic epoch_restart,
    input abq_pkg::time_t publish_epoch
);
  import abq_pkg::*;

  // Properties that look back or ahead start one cycle after a reset
  logic out_of_reset;

  abq_chk_reset u_reset (
      .clk         (clk),
      .rst_n       (rst_n),
      .out_of_reset(out_of_reset)
  );

  // Merge hold is one cycle at a time
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset && !ready |=> ready)
  else $error("slot map: merge held for two cycles in a row");

  // Lane 1 only with lane 0, and frame starts as one pair of words
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid[1] |-> rec_valid[0])
  else $error("slot map: record lane 1 valid without lane 0");

  assert property (@(posedge clk) disable iff (!rst_n)
      rec_frame_start |-> rec_valid == 2'b11 && is_frame_first(
      rec_word[0]
  ) && rec_word[1][REC_INPUT_LSB+:INPUT_W] == REC_CODE_FRAME &&
      rec_word[1][REC_FLAGS_LSB+FRAME_FLAG_SECOND])
  else $error("slot map: frame-start words not paired on lanes 0 and 1");

  // Mapped slots count modulo the LEN that the last frame start took, also
  // before the boundary of a LEN taken while RUN = 0. That LEN reaches the
  // placed cycle the cycle after the frame number moves. Until the first
  // frame start after a reset or an epoch restart they count modulo the LEN
  // in effect, so there the larger of the two bounds them.
  logic [FRAME_W-1:0] frame_seen;
  logic frame_moved;
  logic numbering_fresh;
  abq_slot_pkg::len_t numbering_len_last;
  abq_slot_pkg::len_t numbering_len;
  abq_slot_pkg::len_t mapping_len;

  assign numbering_len = !out_of_reset || frame_moved ? placed_len : numbering_len_last;
  assign mapping_len = numbering_fresh && placed_len > numbering_len ? placed_len : numbering_len;

  always_ff @(posedge clk) begin
    frame_seen <= frame_number;
    frame_moved <= out_of_reset && frame_number != frame_seen;
    numbering_len_last <= numbering_len;
    if (!rst_n || epoch_restart) begin
      numbering_fresh <= 1'b1;
    end else if (frame_moved) begin
      numbering_fresh <= 1'b0;
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assert property (@(posedge clk) disable iff (!rst_n)
        out_of_reset && rec_valid[lane] && !rec_frame_start |->
            rec_word[lane][REC_INPUT_LSB+:INPUT_W] < INPUT_W'(NUM_DATA_INPUTS)
            && abq_slot_pkg::len_t'(rec_mapped_slot[lane]) < $past(
        mapping_len
    ))
    else $error("slot map: detection word %0d has a bad input or mapped slot", lane);
  end

  // An uncovered detection always carries the servo-unlocked flag
  for (genvar lane = 0; lane < LANES; lane++) begin : g_covered
    assert property (@(posedge clk) disable iff (!rst_n)
        rec_valid[lane] && !rec_frame_start && !rec_covered[lane] |->
            rec_word[lane][REC_FLAGS_LSB+FLAG_UNLOCKED])
    else $error("slot map: uncovered detection on lane %0d without the unlocked flag", lane);
  end

  // The sifting settings change only with a frame start while records flow;
  // a RUN gap may bring settings taken at once
  logic sift_cfg_known;
  sift_cfg_t sift_cfg_last;

  always_ff @(posedge clk) begin
    if (!rst_n || !run) begin
      sift_cfg_known <= 1'b0;
    end else if (rec_valid[0]) begin
      sift_cfg_known <= 1'b1;
    end
    if (rec_valid[0]) begin
      sift_cfg_last <= rec_sift_cfg;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid[0] && !rec_frame_start && sift_cfg_known |-> rec_sift_cfg == sift_cfg_last)
  else $error("slot map: sifting settings changed inside a frame");

  // Marks: restart only on a frame start, reconfig on a frame start or
  // alone outside a run, where no record can meet it
  assert property (@(posedge clk) disable iff (!rst_n) rec_restart |-> rec_frame_start)
  else $error("slot map: restart mark without a frame start");

  assert property (@(posedge clk) disable iff (!rst_n)
      rec_reconfig |-> rec_frame_start || !rec_run && rec_valid == '0)
  else $error("slot map: reconfig mark alone inside a run");

  // Inside a run the decoy settings change only on a frame start marked
  // reconfig, and the register file changes them only with a write pulse
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset && rec_run && $past(
      rec_run
  ) && rec_decoy_cfg != $past(
      rec_decoy_cfg
  ) |-> rec_frame_start && rec_reconfig)
  else $error("slot map: decoy settings changed without a reconfig frame start");

  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset && ctl_decoy != $past(
      ctl_decoy
  ) |-> ctl_decoy_write)
  else $error("slot map: written decoy settings changed with no write pulse");

  // The frame counter moves by one at a time
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset |-> frame_number == $past(
      frame_number
  ) || frame_number == $past(
      frame_number
  ) + 1'b1)
  else $error("slot map: frame number jumped from %0d to %0d", $past(frame_number), frame_number);

  assert property (@(posedge clk) disable iff (!rst_n) !queue_overflow)
  else $error("slot map: skid queue overflow");

  // Output order: each frame start is one more than the previous, and
  // slots never fall within a frame; a RUN gap restarts the comparison
  logic have_frame;
  logic have_slot;
  logic [FRAME_W-1:0] out_frame;
  logic [SLOT_W-1:0] out_slot;
  logic order_error;
  logic pair_error;
  logic [FRAME_W-1:0] next_frame;
  logic next_have_frame;
  logic next_have_slot;
  logic [SLOT_W-1:0] next_slot;

  always_comb begin
    order_error = 1'b0;
    pair_error = 1'b0;
    next_frame = out_frame;
    next_have_frame = have_frame;
    next_have_slot = have_slot;
    next_slot = out_slot;
    if (rec_frame_start) begin
      if (next_have_frame && rec_word[0][FRAME_W-1:0] != next_frame + 1'b1) begin
        order_error = 1'b1;
      end
      next_frame = rec_word[0][FRAME_W-1:0];
      next_have_frame = 1'b1;
      next_have_slot = 1'b0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (rec_valid[lane]) begin
          if (next_have_frame
              && rec_word[lane][FRAME_LOW_W-1:0] != next_frame[FRAME_LOW_W-1:0]) begin
            pair_error = 1'b1;
          end
          if (next_have_slot && rec_word[lane][REC_SLOT_LSB+:SLOT_W] < next_slot) begin
            order_error = 1'b1;
          end
          next_have_slot = 1'b1;
          next_slot = rec_word[lane][REC_SLOT_LSB+:SLOT_W];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !run) begin
      have_frame <= 1'b0;
      have_slot  <= 1'b0;
    end else begin
      have_frame <= next_have_frame;
      have_slot  <= next_have_slot;
    end
    out_frame <= next_frame;
    out_slot  <= next_slot;
  end

  assert property (@(posedge clk) disable iff (!rst_n) !order_error)
  else $error("slot map: frame number or slot in frame out of order");

  assert property (@(posedge clk) disable iff (!rst_n) !pair_error)
  else $error("slot map: detection carries another frame number than its frame start");

  // Epoch 0 is held before any event after it is selected. A detection
  // tied with the pilot goes ahead of it and may be selected earlier.
  logic  uncovered_seen;
  time_t uncovered_last;
  logic  early_event;
  logic  late_epoch;
  logic  seen_now;
  time_t last_now;

  always_comb begin
    early_event = 1'b0;
    seen_now = uncovered_seen;
    last_now = uncovered_last;
    for (int lane = 0; lane < LANES; lane++) begin
      if (select_valid[lane] && new_valid && old_valid && time_before(
              select_time[lane], new_epoch
          ) && time_before(
              select_time[lane], old_epoch
          )) begin
        early_event = 1'b1;
      end
      if (select_valid[lane] && !new_valid) begin
        seen_now = 1'b1;
        last_now = select_time[lane];
      end
    end
    late_epoch = epoch_publish && !epoch_restart && !new_valid && seen_now &&
        time_before(publish_epoch, last_now);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || epoch_restart || epoch_publish) begin
      uncovered_seen <= 1'b0;
    end else if (!new_valid && |select_valid) begin
      uncovered_seen <= 1'b1;
    end
    if (!new_valid) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (select_valid[lane]) begin
          uncovered_last <= select_time[lane];
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !early_event)
  else $error("slot map: an event older than both held epochs was selected");

  assert property (@(posedge clk) disable iff (!rst_n) !late_epoch)
  else $error("slot map: an event after epoch 0 was selected before epoch 0 was held");

endmodule

bind abq_slot_map abq_slot_map_chk u_slot_map_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .ready          (ready),
    .run            (ctl.run),
    .rec_valid      (rec.valid),
    .rec_word       (rec.word),
    .rec_mapped_slot(rec.mapped_slot),
    .rec_frame_start(rec.frame_start),
    .rec_covered    (rec.covered),
    .rec_sift_cfg   (rec.sift_cfg),
    .rec_run        (rec.run),
    .rec_restart    (rec.restart),
    .rec_reconfig   (rec.reconfig),
    .rec_decoy_cfg  (rec.decoy_cfg),
    .ctl_decoy      (ctl.decoy),
    .ctl_decoy_write(ctl.decoy_write),
    .placed_len     (placed_len),
    .frame_number   (ctl.frame_number),
    .queue_overflow (queue_overflow),
    .select_valid   (det_valid[DELAY-1]),
    .select_time    (det_time[DELAY-1]),
    .new_valid      (new_valid),
    .old_valid      (old_valid),
    .new_epoch      (held_new.epoch),
    .old_epoch      (held_old.epoch),
    .epoch_publish  (epoch.publish),
    .epoch_restart  (epoch.restart),
    .publish_epoch  (epoch.bundle.epoch)
);
