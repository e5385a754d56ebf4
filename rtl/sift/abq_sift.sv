// Sifting unit between the slot map and the DMA. In a sifted frame the
// records go through classification, grouping by mapped slot and packing into
// code-13 words, and words, raw records and frame starts leave in stream
// order from an output queue. Records of a frame that is not sifted pass
// straight through in the same cycle while nothing is held, and through the
// pipeline as raw records while something is.
module abq_sift #(
    parameter int unsigned COUNT_W = abq_pkg::SIFT_COUNTER_W
) (
    input logic clk,
    input logic rst_n,
    abq_record_if.sink in,
    abq_record_if.slot out,
    abq_sift_ctl_if.sift ctl,
    abq_stats_ctl_if.sift snapshot
);
  import abq_pkg::*;
  import abq_sift_pkg::*;

  localparam int unsigned FILL_W = $clog2(QUEUE_DEPTH) + 1;

  classified_t classified;
  increments_t record_counts;
  grouped_t grouped;
  logic group_open;
  logic [QUEUE_PORTS-1:0] push_valid;
  queue_entry_t [QUEUE_PORTS-1:0] push_entry;
  increments_t closed_counts;
  increments_t increments;
  logic word_open;
  logic [SIFT_COUNT_W:0] word_events;
  logic [LANES-1:0] pop_valid;
  record_t [LANES-1:0] pop_word;
  logic pop_frame_start;
  logic [FILL_W-1:0] fill;
  logic [QUEUE_PORTS-1:0] write_valid;
  logic [SIFT_COUNTERS-1:0][SIFT_COUNTER_W-1:0] running_count;

  // Anything held; a dropped record leaves nothing to send, so it holds
  // nothing back
  logic classified_any;
  logic grouped_any;
  logic holding;
  logic bypass;

  always_comb begin
    classified_any = classified.frame_start;
    grouped_any = grouped.frame_start;
    for (int lane = 0; lane < LANES; lane++) begin
      classified_any |= classified.lanes[lane].record_class inside {CLASS_RAW, CLASS_KEPT};
      grouped_any |= grouped.tokens[lane].kind != TOKEN_NONE;
    end
  end

  assign holding = classified_any || grouped_any || group_open || word_open || write_valid != '0
      || fill != '0;
  assign bypass = !holding && !in.sift_cfg.enable;

  // Stages
  abq_sift_classify u_classify (
      .clk          (clk),
      .rst_n        (rst_n),
      .enter        (!bypass),
      .run          (ctl.run),
      .valid        (in.valid),
      .word         (in.word),
      .mapped_slot  (in.mapped_slot),
      .covered      (in.covered),
      .frame_start  (in.frame_start),
      .cfg          (in.sift_cfg),
      .classified   (classified),
      .record_counts(record_counts)
  );

  abq_sift_group u_group (
      .clk       (clk),
      .rst_n     (rst_n),
      .classified(classified),
      .grouped   (grouped),
      .group_open(group_open)
  );

  abq_sift_pack u_pack (
      .clk          (clk),
      .rst_n        (rst_n),
      .grouped      (grouped),
      .push_valid   (push_valid),
      .push_entry   (push_entry),
      .closed_counts(closed_counts),
      .word_open    (word_open),
      .word_events  (word_events)
  );

  abq_sift_queue u_queue (
      .clk            (clk),
      .rst_n          (rst_n),
      .push_valid     (push_valid),
      .push_entry     (push_entry),
      .pop_valid      (pop_valid),
      .pop_word       (pop_word),
      .pop_frame_start(pop_frame_start),
      .fill           (fill),
      .write_valid    (write_valid)
  );

  // Counts
  always_comb begin
    for (int index = 0; index < SIFT_COUNTERS; index++) begin
      increments[index] = record_counts[index] | closed_counts[index];
    end
  end

  abq_sift_count #(
      .COUNT_W(COUNT_W)
  ) u_count (
      .clk          (clk),
      .rst_n        (rst_n),
      .taken        (snapshot.take),
      .increments   (increments),
      .snapshot     (ctl.counts),
      .running_count(running_count)
  );

  // Output: the input itself while nothing is held, else the queue. Only the
  // valid bits look at the committed enable, so the wide word mux is steered
  // by registers alone and the input reaches the output through one mux.
  always_comb begin
    out.sift_cfg = in.sift_cfg;
    out.decoy_cfg = in.decoy_cfg;
    out.run = in.run;
    out.restart = in.restart;
    out.reconfig = in.reconfig;
    out.slot_class = '0;
    if (holding) begin
      out.valid = pop_valid;
      out.word = pop_word;
      out.mapped_slot = '0;
      out.covered = '0;
      out.frame_start = pop_frame_start;
    end else begin
      out.valid = in.sift_cfg.enable ? '0 : in.valid;
      out.word = in.word;
      out.mapped_slot = in.mapped_slot;
      out.covered = in.covered;
      out.frame_start = in.frame_start && !in.sift_cfg.enable;
    end
  end

  assign ctl.busy   = holding || (|in.valid && !bypass);
  assign ctl.active = in.sift_cfg.enable;

endmodule
