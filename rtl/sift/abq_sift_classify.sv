// Input stage of the sifting unit. Each lane's detection record is sorted by
// its input's SIFT_MAP nibble into raw, kept (with basis and bit) or dropped,
// using the settings committed for its frame, and registered together with
// the frame start, the end of a run (the first cycle of rec.run = 0) and a
// seed change. The record counts of
// the cycle are registered alongside, so they line up with the stats take.
module abq_sift_classify (
    input logic clk,
    input logic rst_n,
    input logic enter,
    input logic run_end,
    input logic [abq_pkg::LANES-1:0] valid,
    input abq_pkg::record_t [abq_pkg::LANES-1:0] word,
    input logic [abq_pkg::LANES-1:0][abq_pkg::SLOT_W-1:0] mapped_slot,
    input logic [abq_pkg::LANES-1:0] covered,
    input logic [abq_pkg::LANES-1:0][abq_pkg::DECOY_CLASS_W-1:0] slot_class,
    input logic frame_start,
    input abq_pkg::sift_cfg_t cfg,
    output abq_sift_pkg::classified_t classified,
    output abq_sift_pkg::increments_t record_counts
);
  import abq_pkg::*;
  import abq_sift_pkg::*;

  logic mark_seen;
  classified_t next;
  increments_t counts_next;

  // Classification of one lane
  always_comb begin
    next = '0;
    counts_next = '0;
    next.frame_start = enter && frame_start;
    next.run_end = enter && run_end;
    next.squash = cfg.squash;
    next.reload = cfg.seed_mark != mark_seen;
    next.seed = cfg.seed;

    for (int lane = 0; lane < LANES; lane++) begin
      logic [PHASE_W-1:0] phase;
      record_flags_t flags;
      sift_input_t setting;
      logic flagged;
      logic data_input;

      phase = word[lane][REC_PHASE_LSB+:PHASE_W];
      flags = word[lane][REC_FLAGS_LSB+:4];
      setting = cfg.map[word[lane][REC_INPUT_LSB+:DATA_INPUT_W]];
      data_input = word[lane][REC_INPUT_LSB+:INPUT_W] < INPUT_W'(NUM_DATA_INPUTS);
      flagged = (cfg.drop.unlocked && flags.unlocked) || (cfg.drop.afterpulse && flags.afterpulse)
          || (cfg.drop.in_marker && flags.in_marker) || (cfg.drop.out_of_gate && !flags.in_gate);

      next.lanes[lane].word = word[lane];
      next.lanes[lane].mapped_slot = mapped_slot[lane];
      next.lanes[lane].slot = word[lane][REC_SLOT_LSB+:SLOT_W];
      next.lanes[lane].check = word[lane][REC_FRAME_LSB+:SIFT_CHECK_W];
      next.lanes[lane].slot_class = slot_class[lane];
      next.lanes[lane].basis = setting.basis;
      next.lanes[lane].bit_value = setting.fixed_bit;
      next.lanes[lane].record_class = CLASS_NONE;

      if (enter && valid[lane] && !frame_start) begin
        if (!cfg.enable || !data_input || setting.kind == SIFT_RAW) begin
          next.lanes[lane].record_class = CLASS_RAW;
        end else if (setting.kind == SIFT_DROP) begin
          next.lanes[lane].record_class = CLASS_DROPPED;
          counts_next[SIFT_CNT_MODE_DROP] += INCREMENT_W'(1);
        end else if (!covered[lane]) begin
          next.lanes[lane].record_class = CLASS_DROPPED;
          counts_next[SIFT_CNT_UNCOVERED] += INCREMENT_W'(1);
        end else if (flagged) begin
          next.lanes[lane].record_class = CLASS_DROPPED;
          counts_next[SIFT_CNT_FLAG_DROP] += INCREMENT_W'(1);
        end else if (setting.kind == SIFT_FIXED) begin
          if (in_window(phase, cfg.accept)) begin
            next.lanes[lane].record_class = CLASS_KEPT;
          end else begin
            next.lanes[lane].record_class = CLASS_DROPPED;
            counts_next[SIFT_CNT_INCONCLUSIVE] += INCREMENT_W'(1);
          end
        end else if (in_window(phase, cfg.early)) begin
          next.lanes[lane].record_class = CLASS_KEPT;
          next.lanes[lane].bit_value = 1'b0;
        end else if (in_window(phase, cfg.late)) begin
          next.lanes[lane].record_class = CLASS_KEPT;
          next.lanes[lane].bit_value = 1'b1;
        end else begin
          next.lanes[lane].record_class = CLASS_DROPPED;
          counts_next[SIFT_CNT_INCONCLUSIVE] += INCREMENT_W'(1);
        end
      end
    end
  end

  // Stage register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mark_seen <= 1'b0;
      classified.frame_start <= 1'b0;
      classified.run_end <= 1'b0;
      classified.reload <= 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        classified.lanes[lane].record_class <= CLASS_NONE;
      end
      record_counts <= '0;
    end else begin
      mark_seen <= cfg.seed_mark;
      classified.frame_start <= next.frame_start;
      classified.run_end <= next.run_end;
      classified.reload <= next.reload;
      for (int lane = 0; lane < LANES; lane++) begin
        classified.lanes[lane].record_class <= next.lanes[lane].record_class;
      end
      record_counts <= counts_next;
    end
    classified.squash <= next.squash;
    classified.seed   <= next.seed;
    for (int lane = 0; lane < LANES; lane++) begin
      classified.lanes[lane].basis <= next.lanes[lane].basis;
      classified.lanes[lane].bit_value <= next.lanes[lane].bit_value;
      classified.lanes[lane].mapped_slot <= next.lanes[lane].mapped_slot;
      classified.lanes[lane].slot <= next.lanes[lane].slot;
      classified.lanes[lane].check <= next.lanes[lane].check;
      classified.lanes[lane].slot_class <= next.lanes[lane].slot_class;
      classified.lanes[lane].word <= next.lanes[lane].word;
    end
  end

endmodule
