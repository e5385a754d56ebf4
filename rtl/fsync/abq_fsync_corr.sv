// Marker correlator of the frame sync. A scan walks the frozen histogram in
// sweeps: each sweep reads successive words from a base word, and 16 lanes
// each add one word's 16 bins times the bipolar marker weights of their own
// offset, so lane l of the sweep at word g scores offset 16g + l. In
// pilot-aligned mode a sweep starts at word 16i and only lane 0 is used.
// All-offsets results leave one per cycle through a shift register, which
// is why such a sweep is never shorter than 16 words.
module abq_fsync_corr
  import abq_pkg::*;
  import abq_fsync_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                     start,
    input logic                     stop,
    input logic                     all_offsets,
    input logic [PILOT_INDEX_W-1:0] len_pilots_m1,
    input logic [ MARKER_LEN_W-1:0] marker_len,
    input logic [   MARKER_MAX-1:0] marker,

    // Histogram reads
    output logic                      read_en,
    output logic   [HWORD_ADDR_W-1:0] read_addr,
    input  hword_t                    read_data,

    // Scores in offset order
    output logic                result_valid,
    output score_t              result_score,
    output logic   [SLOT_W-1:0] result_offset,
    output logic                done,
    output logic                busy
);

  // Sweep sequencer
  typedef enum logic [1:0] {
    SEQ_IDLE,
    SEQ_RUN,
    SEQ_FLUSH
  } seq_state_e;

  seq_state_e                    seq_state;
  logic       [HWORD_ADDR_W-1:0] word;
  logic       [HWORD_ADDR_W-1:0] base;
  logic       [HWORD_ADDR_W-1:0] last_word;
  logic       [HWORD_ADDR_W-1:0] last_base;
  logic       [      STEP_W-1:0] step;
  logic       [      STEP_W-1:0] last_step;
  logic       [      STEP_W-1:0] pilot_steps;
  logic       [      STEP_W-1:0] all_steps;
  logic                          mode_all;
  logic                          sweep_last;
  logic                          scan_last;

  // Words per sweep: lane 15 needs bins up to 15 + MARKER_LEN - 1 past the base
  logic       [      STEP_W-1:0] pilot_words;
  logic       [      STEP_W-1:0] all_words;

  assign pilot_words = STEP_W'(((MARKER_LEN_W + 1)'(marker_len) + (MARKER_LEN_W + 1)'(BINS - 1))
                               >> BIN_SEL_W);
  assign all_words = STEP_W'(((MARKER_LEN_W + 1)'(marker_len) + (MARKER_LEN_W + 1)'(2 * BINS - 2))
                             >> BIN_SEL_W);
  assign pilot_steps = pilot_words == '0 ? STEP_W'(1) : pilot_words;
  assign all_steps = all_words < STEP_W'(MIN_ALL_STEPS) ? STEP_W'(MIN_ALL_STEPS) : all_words;
  assign last_word = {len_pilots_m1, {BIN_SEL_W{1'b1}}};
  assign last_base = mode_all ? last_word : {len_pilots_m1, {BIN_SEL_W{1'b0}}};
  assign sweep_last = step == last_step;
  assign scan_last = sweep_last && base == last_base;

  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      seq_state <= SEQ_IDLE;
    end else begin
      case (seq_state)
        SEQ_IDLE:  if (start) seq_state <= SEQ_RUN;
        SEQ_RUN:   if (scan_last) seq_state <= SEQ_FLUSH;
        SEQ_FLUSH: if (done) seq_state <= SEQ_IDLE;
        default:   seq_state <= SEQ_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (seq_state == SEQ_IDLE) begin
      mode_all <= all_offsets;
      last_step <= (all_offsets ? all_steps : pilot_steps) - 1'b1;
      base <= '0;
      word <= '0;
      step <= '0;
    end else if (seq_state == SEQ_RUN) begin
      if (sweep_last) begin
        step <= '0;
        base <= base + (mode_all ? HWORD_ADDR_W'(1) : HWORD_ADDR_W'(BINS));
        word <= base + (mode_all ? HWORD_ADDR_W'(1) : HWORD_ADDR_W'(BINS));
      end else begin
        step <= step + 1'b1;
        word <= word == last_word ? '0 : word + 1'b1;
      end
    end
  end

  assign read_en   = seq_state == SEQ_RUN;
  assign read_addr = word;
  assign busy      = seq_state != SEQ_IDLE;

  // Tags ride with the read
  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic final_sweep;
    logic [STEP_W-1:0] step;
    logic [SLOT_W-1:0] offset;
  } tag_t;

  tag_t issue_tag;
  tag_t tag_read;
  tag_t tag_data;
  tag_t tag_tree;
  // The step number is not needed past the window stage
  /* verilator lint_off UNUSEDSIGNAL */
  tag_t tag_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  assign issue_tag = '{
          valid: read_en,
          first: step == '0,
          last: sweep_last,
          final_sweep: base == last_base,
          step: step,
          offset: SLOT_W'(base) << BIN_SEL_W
      };

  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      tag_read.valid <= 1'b0;
      tag_data.valid <= 1'b0;
      tag_tree.valid <= 1'b0;
      tag_sum.valid  <= 1'b0;
    end else begin
      tag_read.valid <= issue_tag.valid;
      tag_data.valid <= tag_read.valid;
      tag_tree.valid <= tag_data.valid;
      tag_sum.valid  <= tag_tree.valid;
    end
  end

  always_ff @(posedge clk) begin
    tag_read[$bits(tag_t)-2:0] <= issue_tag[$bits(tag_t)-2:0];
    tag_data[$bits(tag_t)-2:0] <= tag_read[$bits(tag_t)-2:0];
    tag_tree[$bits(tag_t)-2:0] <= tag_data[$bits(tag_t)-2:0];
    tag_sum[$bits(tag_t)-2:0]  <= tag_tree[$bits(tag_t)-2:0];
  end

  // Weight window: position p holds marker slot 16 (step - 1) + p
  logic [MARKER_CHUNKS-1:0][BINS-1:0] chunks;
  logic [WINDOW_BITS-1:0] window_plus;
  logic [WINDOW_BITS-1:0] window_minus;
  logic [WINDOW_BITS-1:0] window_bits;
  logic [CHUNK_SEL_W-1:0] previous_chunk;

  assign chunks = marker;
  assign previous_chunk = CHUNK_SEL_W'(tag_read.step - 1'b1);

  always_comb begin
    window_bits = '0;
    if (tag_read.step != '0 && 32'(tag_read.step) <= MARKER_CHUNKS) begin
      window_bits[BINS-1:0] = chunks[previous_chunk];
    end
    if (32'(tag_read.step) < MARKER_CHUNKS) begin
      window_bits[WINDOW_BITS-1:BINS] = chunks[tag_read.step[CHUNK_SEL_W-1:0]];
    end
  end

  always_ff @(posedge clk) begin
    for (int position = 0; position < WINDOW_BITS; position++) begin
      automatic logic signed [STEP_W+BIN_SEL_W+1:0] slot_index;
      automatic logic in_range;
      slot_index = $signed({2'b00, tag_read.step, {BIN_SEL_W{1'b0}}}) -
          (STEP_W + BIN_SEL_W + 2)'(BINS) + (STEP_W + BIN_SEL_W + 2)'(position);
      in_range = slot_index >= 0 && slot_index < $signed((STEP_W + BIN_SEL_W + 2)'(marker_len));
      window_plus[position]  <= in_range && window_bits[position];
      window_minus[position] <= in_range && !window_bits[position];
    end
  end

  // Adder trees: bin terms and the first two levels, then the last two
  typedef logic signed [TREE_W-1:0] tree_t;

  tree_t [CORR_LANES-1:0][3:0] partial;
  tree_t [CORR_LANES-1:0]      lane_sum;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < CORR_LANES; lane++) begin
      for (int quarter = 0; quarter < 4; quarter++) begin
        automatic tree_t quarter_sum = '0;
        for (int offset_bin = 0; offset_bin < 4; offset_bin++) begin
          automatic int unsigned bin = 4 * quarter + offset_bin;
          automatic logic [BIN_SEL_W:0] position = (BIN_SEL_W + 1)'(BINS + bin - lane);
          automatic tree_t term = tree_t'({1'b0, read_data[bin]});
          if (window_plus[position]) begin
            quarter_sum = quarter_sum + term;
          end else if (window_minus[position]) begin
            quarter_sum = quarter_sum - term;
          end
        end
        partial[lane][quarter] <= quarter_sum;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < CORR_LANES; lane++) begin
      lane_sum[lane] <= (partial[lane][0] + partial[lane][1]) + (partial[lane][2] + partial[lane][3]);
    end
  end

  // Lane accumulators
  score_t [CORR_LANES-1:0] accumulator;
  score_t [CORR_LANES-1:0] sweep_score;

  always_comb begin
    for (int lane = 0; lane < CORR_LANES; lane++) begin
      sweep_score[lane] = (tag_sum.first ? score_t'(0) : accumulator[lane])
                        + score_t'(lane_sum[lane]);
    end
  end

  always_ff @(posedge clk) begin
    if (tag_sum.valid) begin
      accumulator <= sweep_score;
    end
  end

  // Result shift register
  score_t [CORR_LANES-1:0] shift_score;
  logic   [    SLOT_W-1:0] shift_offset;
  logic   [CORR_LANES-1:0] shift_valid;
  logic                    shift_final;

  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      shift_valid <= '0;
      shift_final <= 1'b0;
    end else if (tag_sum.valid && tag_sum.last) begin
      shift_valid <= mode_all ? {CORR_LANES{1'b1}} : CORR_LANES'(1);
      shift_final <= tag_sum.final_sweep;
    end else begin
      shift_valid <= shift_valid >> 1;
    end
  end

  always_ff @(posedge clk) begin
    if (tag_sum.valid && tag_sum.last) begin
      shift_score  <= sweep_score;
      shift_offset <= tag_sum.offset;
    end else begin
      shift_score  <= shift_score >> SCORE_W;
      shift_offset <= shift_offset + 1'b1;
    end
  end

  assign result_valid  = shift_valid[0];
  assign result_score  = shift_score[0];
  assign result_offset = shift_offset;
  assign done          = shift_valid == CORR_LANES'(1) && shift_final;

endmodule
