// Sifting unit between the slot map and the DMA. In a sifted frame the
// records go through classification, grouping by mapped slot and packing into
// code-13 words, and words, raw records and frame starts leave in stream
// order from an output queue. Records of a frame that is not sifted pass
// straight to the output register while nothing is held, and through the
// pipeline as raw records while something is. The run state leaves with the
// records: it follows the input while nothing is held, and otherwise falls
// only once the last word of the run has left. The decoy tap gets every
// closed group, frame start and end of run three cycles after the input.
module abq_sift #(
    parameter int unsigned COUNT_W = abq_pkg::SIFT_COUNTER_W
) (
    input logic clk,
    input logic rst_n,
    abq_record_if.sink in,
    abq_record_if.slot out,
    abq_sift_ctl_if.sift ctl,
    abq_stats_ctl_if.sift snapshot,
    abq_decoy_tap_if.sift tap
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
  logic push_run_end;
  increments_t closed_counts;
  increments_t increments;
  logic word_open;
  logic [SIFT_COUNT_W:0] word_events;
  logic [LANES-1:0] pop_valid;
  record_t [LANES-1:0] pop_word;
  logic [LANES-1:0][DECOY_CLASS_W-1:0] pop_slot_class;
  logic pop_frame_start;
  logic [FILL_W-1:0] fill;
  logic [QUEUE_PORTS-1:0] write_valid;
  logic write_run_end;
  logic run_gap;
  logic run_idle_end;
  logic run_owed;
  logic [SIFT_COUNTERS-1:0][SIFT_COUNTER_W-1:0] running_count;

  // End of a run at the input
  logic run_seen;
  logic run_end;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_seen <= 1'b0;
    end else begin
      run_seen <= in.run;
    end
  end

  assign run_end = run_seen && !in.run;
  assign ctl.run_seen = run_seen;

  // Anything held, an end of run on its way included; a dropped record
  // leaves nothing to send, so it holds nothing back
  logic classified_any;
  logic grouped_any;
  logic ends_held;
  logic holding;
  logic bypass;

  always_comb begin
    classified_any = classified.frame_start || classified.run_end;
    grouped_any = grouped.frame_start || grouped.run_end;
    for (int lane = 0; lane < LANES; lane++) begin
      classified_any |= classified.lanes[lane].record_class inside {CLASS_RAW, CLASS_KEPT};
      grouped_any |= grouped.tokens[lane].kind != TOKEN_NONE;
    end
  end

  assign ends_held = write_run_end || run_gap || run_owed || run_idle_end;
  assign holding = classified_any || grouped_any || group_open || word_open || write_valid != '0
      || fill != '0 || ends_held;
  assign bypass = !holding && !in.sift_cfg.enable;

  // Stages
  abq_sift_classify u_classify (
      .clk          (clk),
      .rst_n        (rst_n),
      .enter        (!bypass),
      .run_end      (run_end),
      .valid        (in.valid),
      .word         (in.word),
      .mapped_slot  (in.mapped_slot),
      .covered      (in.covered),
      .slot_class   (in.slot_class),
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

  // Frame starts and ends of run that pass straight through reach the tap
  // as late as those that go through the stages, so the tap keeps stream
  // order
  logic [1:0] passed_frame_start;
  logic [1:0] passed_run_end;
  tap_group_t [LANES-1:0] tap_groups;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      passed_frame_start <= '0;
      passed_run_end <= '0;
    end else begin
      passed_frame_start <= {passed_frame_start[0], bypass && in.frame_start};
      passed_run_end <= {passed_run_end[0], bypass && run_end};
    end
  end

  abq_sift_pack u_pack (
      .clk               (clk),
      .rst_n             (rst_n),
      .grouped           (grouped),
      .passed_frame_start(passed_frame_start[1]),
      .passed_run_end    (passed_run_end[1]),
      .push_valid        (push_valid),
      .push_entry        (push_entry),
      .push_run_end      (push_run_end),
      .closed_counts     (closed_counts),
      .word_open         (word_open),
      .word_events       (word_events),
      .tap_groups        (tap_groups),
      .tap_frame_start   (tap.frame_start),
      .tap_run_end       (tap.run_end)
  );

  // Decoy tap
  typedef tap.tap_kind_e tap_kind_t;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      tap.valid[lane] = tap_groups[lane].valid;
      tap.kind[lane] = tap_kind_t'(tap_groups[lane].kind);
      tap.slot_class[lane] = tap_groups[lane].slot_class;
      tap.basis[lane] = tap_groups[lane].basis;
    end
  end

  abq_sift_queue u_queue (
      .clk            (clk),
      .rst_n          (rst_n),
      .push_valid     (push_valid),
      .push_entry     (push_entry),
      .push_run_end   (push_run_end),
      .pop_valid      (pop_valid),
      .pop_word       (pop_word),
      .pop_slot_class (pop_slot_class),
      .pop_frame_start(pop_frame_start),
      .fill           (fill),
      .write_valid    (write_valid),
      .write_run_end  (write_run_end),
      .run_gap        (run_gap),
      .run_idle_end   (run_idle_end),
      .run_owed       (run_owed)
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

  // Run state at the output. While something is held it rises with the
  // first word of a run or as the run begins, and falls for the gap after
  // the run's last word, or at once where the run ends with nothing to send.
  logic out_run_next;

  always_comb begin
    if (bypass) begin
      out_run_next = in.run;
    end else if (pop_valid != '0) begin
      out_run_next = 1'b1;
    end else if (run_gap || run_idle_end) begin
      out_run_next = 1'b0;
    end else if (classified.run_end || grouped.run_end || write_run_end || run_owed || in.run) begin
      out_run_next = 1'b1;
    end else begin
      out_run_next = out.run;
    end
  end

  // Output register: the input itself while nothing is held, else the queue
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out.valid <= '0;
      out.frame_start <= 1'b0;
      out.run <= 1'b0;
      out.restart <= 1'b0;
      out.reconfig <= 1'b0;
      out.sift_cfg <= SIFT_CFG_RESET;
      out.decoy_cfg <= DECOY_CFG_RESET;
      ctl.busy <= 1'b0;
      ctl.active <= 1'b0;
    end else begin
      out.run <= out_run_next;
      out.sift_cfg <= in.sift_cfg;
      out.decoy_cfg <= in.decoy_cfg;
      if (holding) begin
        out.valid <= pop_valid;
        out.frame_start <= pop_frame_start;
        out.restart <= 1'b0;
        out.reconfig <= 1'b0;
      end else begin
        out.valid <= in.sift_cfg.enable ? '0 : in.valid;
        out.frame_start <= in.frame_start && !in.sift_cfg.enable;
        out.restart <= in.restart && !in.sift_cfg.enable;
        out.reconfig <= in.reconfig && !in.sift_cfg.enable;
      end
      ctl.busy <= holding || (!bypass && (|in.valid || run_end));
      ctl.active <= in.sift_cfg.enable;
    end
    if (holding) begin
      out.word <= pop_word;
      out.mapped_slot <= '0;
      out.covered <= '0;
      out.slot_class <= pop_slot_class;
    end else begin
      out.word <= in.word;
      out.mapped_slot <= in.mapped_slot;
      out.covered <= in.covered;
      out.slot_class <= in.slot_class;
    end
  end

endmodule
