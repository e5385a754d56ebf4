// Marker correlator of the frame sync. A scan walks the frozen histogram in
// sweeps: lane l of the sweep at base word g scores offset 16g + l, adding
// each word's 16 bins times the bipolar marker weights of its own offset.
// A sweep reads only the words that the occupancy map marks, found with a
// priority pick over a window of map rows, so a sparse histogram is scanned
// at one cycle per base word and a full one at one cycle per word read. In
// all-offsets mode the 16 results leave one per cycle through a shift
// register, so such sweeps end at least 16 cycles apart.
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

    // Occupancy map rows, data one cycle after the address
    output logic [PILOT_INDEX_W-1:0] occupied_row_addr,
    input  logic [         BINS-1:0] occupied_row,

    // Scores in offset order
    output logic                result_valid,
    output score_t              result_score,
    output logic   [SLOT_W-1:0] result_offset,
    output logic                done,
    output logic                busy
);

  localparam int unsigned WINDOW_ROWS = 6;
  localparam int unsigned WINDOW_W = WINDOW_ROWS * BINS;
  localparam int unsigned SWEEP_W = MARKER_CHUNKS + 1;
  localparam int unsigned FILL_W = $clog2(WINDOW_ROWS + 1);
  localparam int unsigned POSITION_W = $clog2(WINDOW_W);
  localparam int unsigned SPACING_W = $clog2(CORR_LANES);

  typedef enum logic [1:0] {
    SEQ_IDLE,
    SEQ_FILL,
    SEQ_RUN,
    SEQ_FLUSH
  } seq_state_e;

  seq_state_e                    seq_state;
  logic                          mode_all;
  logic       [HWORD_ADDR_W-1:0] base;
  logic       [HWORD_ADDR_W-1:0] last_base;
  logic       [      STEP_W-1:0] sweep_words;
  logic                          scan_last;

  // Words per sweep: lane 15 needs bins up to 15 + MARKER_LEN - 1 past the base
  logic       [      STEP_W-1:0] pilot_words;
  logic       [      STEP_W-1:0] all_words;

  assign pilot_words = STEP_W'(((MARKER_LEN_W + 1)'(marker_len) + (MARKER_LEN_W + 1)'(BINS - 1))
                               >> BIN_SEL_W);
  assign all_words = STEP_W'(((MARKER_LEN_W + 1)'(marker_len) + (MARKER_LEN_W + 1)'(2 * BINS - 2))
                             >> BIN_SEL_W);
  assign last_base = mode_all ? {len_pilots_m1, {BIN_SEL_W{1'b1}}}
                   : {len_pilots_m1, {BIN_SEL_W{1'b0}}};

  // Map window: row slot r holds map row row_index[r], the row of base
  // word g in slot 0 and the five that follow it, modulo LEN
  logic [     WINDOW_W-1:0]                    window;
  logic [  WINDOW_ROWS-1:0][PILOT_INDEX_W-1:0] row_index;
  logic [PILOT_INDEX_W-1:0]                    fetch_row;
  logic [PILOT_INDEX_W-1:0]                    fetch_row_q;
  logic                                        fetch_request;
  logic                                        fetch_pending;
  logic [       FILL_W-1:0]                    fill_count;
  logic                                        row_advance;

  assign occupied_row_addr = fetch_row;

  // Sweep picks
  logic [      SWEEP_W-1:0] sweep_mask;
  logic [      SWEEP_W-1:0] remaining;
  logic [      SWEEP_W-1:0] pick_set;
  logic [      SWEEP_W-1:0] pick_left;
  logic                     sweep_first;
  logic                     pick_found;
  logic [       STEP_W-1:0] pick_step;
  logic [   POSITION_W-1:0] pick_position;
  logic                     final_step;
  logic                     gap_ok;
  logic [    SPACING_W-1:0] since_final;
  logic                     issue;
  logic [PILOT_INDEX_W-1:0] pick_row;
  logic [ HWORD_ADDR_W-1:0] pick_word;

  always_comb begin
    sweep_mask = SWEEP_W'(window >> base[BIN_SEL_W-1:0]);
    for (int bit_index = 0; bit_index < SWEEP_W; bit_index++) begin
      if (STEP_W'(bit_index) >= sweep_words) begin
        sweep_mask[bit_index] = 1'b0;
      end
    end
    pick_set = sweep_first ? sweep_mask : remaining;
  end

  // Lowest marked word of the sweep
  always_comb begin
    pick_found = 1'b0;
    pick_step  = '0;
    for (int bit_index = SWEEP_W - 1; bit_index >= 0; bit_index--) begin
      if (pick_set[bit_index]) begin
        pick_found = 1'b1;
        pick_step  = STEP_W'(bit_index);
      end
    end
    pick_left = pick_set;
    pick_left[pick_step] = 1'b0;
    pick_position = POSITION_W'(pick_step) + POSITION_W'(base[BIN_SEL_W-1:0]);
    pick_row = row_index[0];
    for (int slot = 1; slot < WINDOW_ROWS; slot++) begin
      if (32'(pick_position[POSITION_W-1:BIN_SEL_W]) == slot) begin
        pick_row = row_index[slot];
      end
    end
    pick_word = {pick_row, pick_position[BIN_SEL_W-1:0]};
  end

  // An empty sweep still issues one step without a read, so every offset
  // gets its score. The final step waits for the result shift register and,
  // where the next base starts a new map row, for the row fetch.
  assign final_step = !pick_found || pick_left == '0;
  assign gap_ok = !mode_all || since_final == '1;
  assign row_advance = (!mode_all || base[BIN_SEL_W-1:0] == '1) && !scan_last;
  assign scan_last = base == last_base;
  assign issue = seq_state == SEQ_RUN
              && (!final_step || (gap_ok && !(row_advance && fetch_pending)));

  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      seq_state <= SEQ_IDLE;
    end else begin
      case (seq_state)
        SEQ_IDLE:  if (start) seq_state <= SEQ_FILL;
        SEQ_FILL:  if (fill_count == FILL_W'(WINDOW_ROWS) && fetch_pending) seq_state <= SEQ_RUN;
        SEQ_RUN:   if (issue && final_step && scan_last) seq_state <= SEQ_FLUSH;
        SEQ_FLUSH: if (done) seq_state <= SEQ_IDLE;
        // Never taken, because the state is reset and only given named values
        /* verilator coverage_off */
        default:   seq_state <= SEQ_IDLE;
        /* verilator coverage_on */
      endcase
    end
  end

  // Row fetches
  assign fetch_request = (seq_state == SEQ_FILL && fill_count != FILL_W'(WINDOW_ROWS))
                      || (issue && final_step && row_advance);

  always_ff @(posedge clk) begin
    if (!rst_n || stop || seq_state == SEQ_IDLE) begin
      fetch_pending <= 1'b0;
    end else begin
      fetch_pending <= fetch_request;
    end
  end

  always_ff @(posedge clk) begin
    if (seq_state == SEQ_IDLE) begin
      fetch_row  <= '0;
      fill_count <= '0;
    end else if (fetch_request) begin
      fetch_row  <= fetch_row == len_pilots_m1 ? '0 : fetch_row + 1'b1;
      fill_count <= fill_count == FILL_W'(WINDOW_ROWS) ? fill_count : fill_count + 1'b1;
    end
    fetch_row_q <= fetch_row;
  end

  // A fill shifts each row in at the top, and a row advance drops slot 0
  // and leaves the top slot to the fetch that it starts
  always_ff @(posedge clk) begin
    if (seq_state == SEQ_FILL && fetch_pending) begin
      window    <= {occupied_row, window[WINDOW_W-1:BINS]};
      row_index <= {fetch_row_q, row_index[WINDOW_ROWS-1:1]};
    end else if (seq_state == SEQ_RUN) begin
      if (issue && final_step && row_advance) begin
        window    <= {{BINS{1'b0}}, window[WINDOW_W-1:BINS]};
        row_index <= {fetch_row_q, row_index[WINDOW_ROWS-1:1]};
      end else if (fetch_pending) begin
        window[WINDOW_W-1-:BINS] <= occupied_row;
        row_index[WINDOW_ROWS-1] <= fetch_row_q;
      end
    end
  end

  // Sweep sequencer
  always_ff @(posedge clk) begin
    if (seq_state == SEQ_IDLE) begin
      mode_all    <= all_offsets;
      sweep_words <= all_offsets ? all_words : (pilot_words == '0 ? STEP_W'(1) : pilot_words);
      base        <= '0;
      sweep_first <= 1'b1;
      since_final <= '1;
    end else if (seq_state == SEQ_RUN) begin
      if (issue) begin
        sweep_first <= final_step;
        remaining   <= pick_left;
      end
      if (issue && final_step) begin
        base        <= base + (mode_all ? HWORD_ADDR_W'(1) : HWORD_ADDR_W'(BINS));
        since_final <= '0;
      end else if (since_final != '1) begin
        since_final <= since_final + 1'b1;
      end
    end
  end

  // Tags ride with the read
  typedef struct packed {
    logic valid;
    logic empty;
    logic first;
    logic last;
    logic final_sweep;
    logic [STEP_W-1:0] step;
    logic [SLOT_W-1:0] offset;
  } tag_t;

  tag_t                    issue_tag;
  logic [HWORD_ADDR_W-1:0] issue_word;
  tag_t                    tag_read;
  tag_t                    tag_data;
  tag_t                    tag_tree;
  // The step number and the empty flag are not needed past the window stage
  /* verilator lint_off UNUSEDSIGNAL */
  tag_t                    tag_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      issue_tag.valid <= 1'b0;
    end else begin
      issue_tag.valid <= issue;
    end
  end

  always_ff @(posedge clk) begin
    issue_tag[$bits(
        tag_t
    )-2:0] <= {
      !pick_found,
      sweep_first,
      final_step,
      scan_last,
      pick_found ? pick_step : STEP_W'(0),
      SLOT_W'(base) << BIN_SEL_W
    };
    issue_word <= pick_word;
  end

  assign read_en   = issue_tag.valid && !issue_tag.empty;
  assign read_addr = issue_word;
  assign busy      = seq_state != SEQ_IDLE;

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

  // Weight window: position p holds marker slot 16 (step - 1) + p. An
  // empty step gets no weights, so whatever the banks return adds nothing.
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
      in_range = !tag_read.empty && slot_index >= 0 &&
          slot_index < $signed((STEP_W + BIN_SEL_W + 2)'(marker_len));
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
  //
  // We sum the high half for both carries out of the low half, so the carry
  // ripples through one half only. A sweep's first step picks the lane sum
  // after the adder, which keeps that select off the carry path.
  localparam int unsigned LOW_W = SCORE_W / 2;
  localparam int unsigned HIGH_W = SCORE_W - LOW_W;

  score_t [CORR_LANES-1:0] accumulator;
  score_t [CORR_LANES-1:0] sweep_score;

  always_comb begin
    for (int lane = 0; lane < CORR_LANES; lane++) begin
      automatic score_t addend = score_t'(lane_sum[lane]);
      automatic logic [LOW_W:0] low_sum;
      automatic logic [HIGH_W-1:0] high_sum;
      // Its low bit only makes the carry in
      /* verilator lint_off UNUSEDSIGNAL */
      automatic logic [HIGH_W:0] high_sum_carry;
      /* verilator lint_on UNUSEDSIGNAL */

      low_sum = {1'b0, accumulator[lane][LOW_W-1:0]} + {1'b0, addend[LOW_W-1:0]};
      high_sum = accumulator[lane][SCORE_W-1:LOW_W] + addend[SCORE_W-1:LOW_W];
      high_sum_carry = {accumulator[lane][SCORE_W-1:LOW_W], 1'b1} + {addend[SCORE_W-1:LOW_W], 1'b1};

      if (tag_sum.first) begin
        sweep_score[lane] = addend;
      end else if (low_sum[LOW_W]) begin
        sweep_score[lane] = {high_sum_carry[HIGH_W:1], low_sum[LOW_W-1:0]};
      end else begin
        sweep_score[lane] = {high_sum, low_sum[LOW_W-1:0]};
      end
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
