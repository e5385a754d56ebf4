// Output stage of the slot map: flags, record words, the mapped slot and
// coverage, with the configuration each record's frame committed; background
// samples and residuals go out whatever RUN is
module abq_slot_out (
    input logic clk,
    input logic rst_n,
    input logic run,

    input abq_slot_pkg::placed_cycle_t placed,
    input abq_slot_pkg::pos_t          map_zero,
    input abq_slot_pkg::len_t          map_len,

    abq_record_if.slot    rec,
    abq_bg_sample_if.slot bg,
    abq_residual_if.slot  resid
);
  import abq_pkg::*;
  import abq_slot_pkg::*;

  localparam int unsigned SUM_W = POS_W + 1;

  function automatic logic in_window(input logic [PHASE_W-1:0] phase,
                                     input logic [PHASE_W-1:0] start,
                                     input logic [PHASE_W-1:0] stop);
    if (start == stop) begin
      return 1'b1;
    end else if (start < stop) begin
      return phase >= start && phase < stop;
    end else begin
      return phase >= start || phase < stop;
    end
  endfunction

  // Mapped slot m = (pos - zero) mod LEN. The reference point lies at most
  // two frames behind the stream, so a record lies less than three frames
  // ahead of it. An uncovered record goes to the slot before the epoch it
  // was compared with, up to about two pilot periods behind the stream, so
  // the range below reaches three frames as well.
  function automatic logic [SLOT_W-1:0] mapped(input pos_t pos, input pos_t zero,
                                               input len_t frame_slots);
    logic signed [SUM_W-1:0] distance;
    logic signed [SUM_W-1:0] len_1;
    logic signed [SUM_W-1:0] len_2;
    logic signed [SUM_W-1:0] len_3;
    distance = SUM_W'($signed(pos - zero));
    len_1 = $signed(SUM_W'(frame_slots));
    len_2 = $signed(SUM_W'({frame_slots, 1'b0}));
    len_3 = len_1 + len_2;
    if (distance < -len_2) begin
      return SLOT_W'(distance + len_3);
    end else if (distance < -len_1) begin
      return SLOT_W'(distance + len_2);
    end else if (distance < 0) begin
      return SLOT_W'(distance + len_1);
    end else if (distance < len_1) begin
      return SLOT_W'(distance);
    end else if (distance < len_2) begin
      return SLOT_W'(distance - len_1);
    end else begin
      return SLOT_W'(distance - len_2);
    end
  endfunction

  logic [PHASE_W-1:0] centre;
  logic [LANES-1:0] in_gate;
  record_flags_t [LANES-1:0] flags;
  record_t [LANES-1:0] word;
  logic [LANES-1:0][SLOT_W-1:0] slot_mapped;
  logic [LANES-1:0] covered;

  assign centre = placed.cfg.gate_start + ((placed.cfg.gate_end - placed.cfg.gate_start) >> 1);

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      in_gate[lane] = in_window(placed.rec[lane].phase, placed.cfg.gate_start, placed.cfg.gate_end);
      flags[lane].in_gate = in_gate[lane];
      flags[lane].in_marker = placed.rec[lane].slot < SLOT_W'(placed.cfg.marker_len);
      flags[lane].afterpulse = placed.rec[lane].tag.gap < placed.cfg.ap_window;
      flags[lane].unlocked = placed.rec[lane].unlocked;
      word[lane] = pack_detection(
        placed.rec[lane].tag.input_id,
        flags[lane],
        placed.rec[lane].phase,
        placed.rec[lane].slot,
        placed.frame
      );
      slot_mapped[lane] = mapped(placed.rec[lane].pos, map_zero, map_len);
      covered[lane] = placed.rec[lane].covered;
    end

    if (placed.frame_start) begin
      word[0] = pack_frame_first(placed.realign, !servo_is_locked(placed.info.state), placed.frame);
      word[0][REC_FLAGS_LSB+FRAME_FLAG_PILOT_B] = placed.info.pilot_b;
      word[1] = pack_frame_second(placed.info.state, placed.info.dco_word, placed.info.phase_error);
      slot_mapped = '0;
      covered = '0;
    end
  end

  // Records and the restart mark, gated by RUN, and the settings of their
  // frame in every cycle. A reconfig mark goes out with its frame start, or
  // alone while RUN = 0, so a lone mark never meets a record. A lone mark
  // that meets the rise of RUN is dropped, because the new run opens with
  // the new settings anyway.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec.valid <= '0;
      rec.frame_start <= 1'b0;
      rec.restart <= 1'b0;
      rec.reconfig <= 1'b0;
      rec.run <= 1'b0;
      rec.sift_cfg <= SIFT_CFG_RESET;
      rec.decoy_cfg <= DECOY_CFG_RESET;
    end else begin
      rec.frame_start <= placed.frame_start && run;
      rec.restart <= placed.restart && run;
      rec.reconfig <= placed.reconfig && (placed.frame_start || !run);
      rec.run <= run;
      for (int lane = 0; lane < LANES; lane++) begin
        rec.valid[lane] <= (placed.frame_start || placed.rec[lane].valid) && run;
      end
      rec.sift_cfg  <= placed.cfg.sift;
      rec.decoy_cfg <= placed.cfg.decoy;
    end
    rec.word <= word;
    rec.mapped_slot <= slot_mapped;
    rec.covered <= covered;
  end

  assign rec.slot_class = '0;

  // A whole-slot gate gives no residuals: light spread over the slot has a
  // phase mean with no restoring force, and the photon offset would walk.
  logic narrow_gate;
  assign narrow_gate = placed.cfg.gate_start != placed.cfg.gate_end;

  // Background samples and residuals of covered detections
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bg.valid <= '0;
      resid.valid <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        bg.valid[lane] <= placed.rec[lane].valid && placed.rec[lane].covered && !in_gate[lane];
        resid.valid[lane] <= placed.rec[lane].valid && placed.rec[lane].covered && in_gate[lane]
            && narrow_gate;
      end
    end
    for (int lane = 0; lane < LANES; lane++) begin
      bg.input_id[lane] <= placed.rec[lane].tag.input_id;
      bg.code[lane] <= placed.rec[lane].tag.code;
      resid.residual[lane] <= placed.rec[lane].phase - centre;
    end
  end

endmodule
