// Decoy-state counters between the slot map and the sifting unit. Every
// record is delayed by two stages, during which the detection records of
// enabled frames look up their slot's class in a table kept once per lane.
// The record side counts the frames leaving the unit, the sifting tap adds
// the groups of each frame, and the judge accepts whole frames, alone or by
// frame sync's tracking windows, into windows that end as held results.
module abq_decoy #(
    parameter int unsigned TABLE_DEPTH = abq_pkg::DECOY_TABLE_DEPTH,
    parameter int unsigned FRAME_COUNT_W = 16,
    parameter int unsigned COUNT_W = abq_pkg::DECOY_COUNTER_W,
    parameter int unsigned TAP_DELAY = 3,
    parameter int unsigned QUEUE_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,
    abq_record_if.sink in,
    abq_record_if.slot out,
    abq_decoy_tap_if.decoy tap,
    abq_fsync_verdict_if.decoy verdict,
    abq_decoy_ctl_if.decoy ctl
);
  import abq_pkg::*;
  import abq_decoy_pkg::*;

  localparam int unsigned SLOT_INDEX_W = $clog2(TABLE_DEPTH);
  localparam int unsigned WORD_ADDR_BITS = $clog2(TABLE_DEPTH / DECOY_ENTRIES_PER_WORD);
  localparam int unsigned FILL_W = $clog2(QUEUE_DEPTH) + 1;

  // Lookups of the records entering the unit
  logic [LANES-1:0] lookup;
  logic [LANES-1:0][SLOT_INDEX_W-1:0] lookup_slot;
  logic [LANES-1:0][DECOY_CLASS_W-1:0] table_class;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lookup[lane] = in.valid[lane] && !in.frame_start && in.decoy_cfg.enable
          && in.word[lane][REC_INPUT_LSB+:INPUT_W] < INPUT_W'(NUM_DATA_INPUTS);
      lookup_slot[lane] = in.word[lane][REC_SLOT_LSB+:SLOT_INDEX_W];
    end
  end

  // The table's own width of the register path
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DECOY_WORD_ADDR_W-1:0] table_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  assign table_addr = ctl.table_addr;

  abq_decoy_table #(
      .DEPTH(TABLE_DEPTH)
  ) u_table (
      .clk       (clk),
      .rst_n     (rst_n),
      .lookup    (lookup),
      .slot      (lookup_slot),
      .slot_class(table_class),
      .request   (ctl.table_request),
      .write     (ctl.table_write),
      .addr      (table_addr[WORD_ADDR_BITS-1:0]),
      .wdata     (ctl.table_wdata),
      .ack       (ctl.table_ack),
      .rdata     (ctl.table_rdata)
  );

  // Stage 1: the lookup in flight
  logic [LANES-1:0] looked_valid;
  record_t [LANES-1:0] looked_word;
  logic [LANES-1:0][SLOT_W-1:0] looked_mapped_slot;
  logic [LANES-1:0] looked_covered;
  logic [LANES-1:0] looked_lookup;
  logic looked_frame_start;
  logic looked_restart;
  logic looked_reconfig;
  logic looked_run;
  sift_cfg_t looked_sift_cfg;
  decoy_cfg_t looked_decoy_cfg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      looked_valid <= '0;
      looked_lookup <= '0;
      looked_frame_start <= 1'b0;
      looked_restart <= 1'b0;
      looked_reconfig <= 1'b0;
      looked_run <= 1'b0;
      looked_sift_cfg <= SIFT_CFG_RESET;
      looked_decoy_cfg <= DECOY_CFG_RESET;
    end else begin
      looked_valid <= in.valid;
      looked_lookup <= lookup;
      looked_frame_start <= in.frame_start;
      looked_restart <= in.restart;
      looked_reconfig <= in.reconfig;
      looked_run <= in.run;
      looked_sift_cfg <= in.sift_cfg;
      looked_decoy_cfg <= in.decoy_cfg;
    end
    looked_word <= in.word;
    looked_mapped_slot <= in.mapped_slot;
    looked_covered <= in.covered;
  end

  // Stage 2: the output, with the class
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out.valid <= '0;
      out.slot_class <= '0;
      out.frame_start <= 1'b0;
      out.restart <= 1'b0;
      out.reconfig <= 1'b0;
      out.run <= 1'b0;
      out.sift_cfg <= SIFT_CFG_RESET;
      out.decoy_cfg <= DECOY_CFG_RESET;
    end else begin
      out.valid <= looked_valid;
      for (int lane = 0; lane < LANES; lane++) begin
        out.slot_class[lane] <= looked_lookup[lane] ? table_class[lane] : '0;
      end
      out.frame_start <= looked_frame_start;
      out.restart <= looked_restart;
      out.reconfig <= looked_reconfig;
      out.run <= looked_run;
      out.sift_cfg <= looked_sift_cfg;
      out.decoy_cfg <= looked_decoy_cfg;
    end
    out.word <= looked_word;
    out.mapped_slot <= looked_mapped_slot;
    out.covered <= looked_covered;
  end

  // Record side, on the output
  logic push;
  entry_kind_e entry_kind;
  logic entry_whole;
  logic entry_reconfig;
  logic entry_qualify;
  logic [DECOY_FRAMES_W-1:0] entry_frames;
  logic [FRAME_W-1:0] entry_number;
  logic [RECORD_COUNTS-1:0][FRAME_COUNT_W-1:0] entry_counts;

  abq_decoy_frame #(
      .FRAME_COUNT_W(FRAME_COUNT_W)
  ) u_frame (
      .clk           (clk),
      .rst_n         (rst_n),
      .valid         (out.valid),
      .word          (out.word),
      .covered       (out.covered),
      .slot_class    (out.slot_class),
      .frame_start   (out.frame_start),
      .restart       (out.restart),
      .reconfig      (out.reconfig),
      .run           (out.run),
      .cfg           (out.decoy_cfg),
      .push          (push),
      .entry_kind    (entry_kind),
      .entry_whole   (entry_whole),
      .entry_reconfig(entry_reconfig),
      .entry_qualify (entry_qualify),
      .entry_frames  (entry_frames),
      .entry_number  (entry_number),
      .entry_counts  (entry_counts)
  );

  // Entries waiting for the tap
  typedef struct packed {
    entry_kind_e kind;
    logic whole;
    logic reconfig;
    logic qualify;
    logic [DECOY_FRAMES_W-1:0] frames;
    logic [FRAME_W-1:0] number;
    logic [RECORD_COUNTS-1:0][FRAME_COUNT_W-1:0] counts;
  } entry_t;

  entry_t entry;
  entry_t head;
  logic pop;
  logic head_valid;

  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [FILL_W-1:0] fill;
  logic tap_pending;
  /* verilator lint_on UNUSEDSIGNAL */

  assign entry = '{
          kind: entry_kind,
          whole: entry_whole,
          reconfig: entry_reconfig,
          qualify: entry_qualify,
          frames: entry_frames,
          number: entry_number,
          counts: entry_counts
      };

  abq_decoy_queue #(
      .WIDTH($bits(entry_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (push),
      .push_data (entry),
      .pop       (pop),
      .head_valid(head_valid),
      .head      (head),
      .fill      (fill)
  );

  // Tap side
  logic done_valid;
  entry_kind_e done_kind;
  logic done_whole;
  logic done_reconfig;
  logic done_qualify;
  logic [DECOY_FRAMES_W-1:0] done_frames;
  logic [FRAME_W-1:0] done_number;
  logic [DECOY_COUNTERS-1:0][FRAME_COUNT_W-1:0] done_counts;
  logic [LANES-1:0][1:0] tap_kind;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      tap_kind[lane] = tap.kind[lane];
    end
  end

  abq_decoy_events #(
      .FRAME_COUNT_W(FRAME_COUNT_W),
      .TAP_DELAY    (TAP_DELAY)
  ) u_events (
      .clk            (clk),
      .rst_n          (rst_n),
      .tap_valid      (tap.valid),
      .tap_kind       (tap_kind),
      .tap_class      (tap.slot_class),
      .tap_basis      (tap.basis),
      .tap_frame_start(tap.frame_start),
      .tap_run_end    (tap.run_end),
      .pop            (pop),
      .head_valid     (head_valid),
      .head_kind      (head.kind),
      .head_whole     (head.whole),
      .head_reconfig  (head.reconfig),
      .head_qualify   (head.qualify),
      .head_frames    (head.frames),
      .head_number    (head.number),
      .head_counts    (head.counts),
      .done_valid     (done_valid),
      .done_kind      (done_kind),
      .done_whole     (done_whole),
      .done_reconfig  (done_reconfig),
      .done_qualify   (done_qualify),
      .done_frames    (done_frames),
      .done_number    (done_number),
      .done_counts    (done_counts),
      .pending        (tap_pending)
  );

  // Judge and result
  logic verdict_good;

  assign verdict_good = verdict.verdict == VERDICT_GOOD;

  logic [DECOY_COUNTERS-1:0][COUNT_W-1:0] result_counts;
  logic [WINDOW_FRAMES_W-1:0] result_frames;

  abq_decoy_judge #(
      .FRAME_COUNT_W(FRAME_COUNT_W),
      .COUNT_W      (COUNT_W)
  ) u_judge (
      .clk           (clk),
      .rst_n         (rst_n),
      .done_valid    (done_valid),
      .done_kind     (done_kind),
      .done_whole    (done_whole),
      .done_reconfig (done_reconfig),
      .done_qualify  (done_qualify),
      .done_frames   (done_frames),
      .done_number   (done_number),
      .done_counts   (done_counts),
      .verdict_valid (verdict.valid),
      .verdict_good  (verdict_good),
      .verdict_first (verdict.first),
      .verdict_next  (verdict.next),
      .release_result(ctl.release_result),
      .result_counts (result_counts),
      .result_frames (result_frames),
      .result_first  (ctl.result_first),
      .result_held   (ctl.result_held),
      .window_open   (ctl.window_open),
      .overrun       (ctl.overrun),
      .done_pulse    (ctl.done_pulse),
      .overrun_pulse (ctl.overrun_pulse)
  );

  always_comb begin
    for (int index = 0; index < DECOY_COUNTERS; index++) begin
      ctl.result_counts[index] = DECOY_COUNTER_W'(result_counts[index]);
    end
  end

  assign ctl.result_frames = 32'(result_frames);

  // Status
  assign ctl.frame_open = in.decoy_cfg.enable;
  // Busy while the end of a run is inside. Records of a run travel with its
  // run state, so this covers every record still here after RUN fell, and
  // the register file leaves records of a running run out of IDLE.
  assign ctl.busy = !in.run && (looked_run || out.run);

endmodule
