// Record side of the decoy counters. It follows the frames on the unit's
// output, counts each frame's detection records by class and notes whatever
// keeps the frame from being whole. Every frame start and every fall of the
// run state hands the frame it closed to the judge as one entry.
module abq_decoy_frame #(
    parameter int unsigned FRAME_COUNT_W = 16,
    parameter int unsigned NUMBER_W = abq_pkg::FRAME_W
) (
    input logic clk,
    input logic rst_n,

    // Record path at the unit's output
    input logic                [abq_pkg::LANES-1:0]                             valid,
    input abq_pkg::record_t    [abq_pkg::LANES-1:0]                             word,
    input logic                [abq_pkg::LANES-1:0]                             covered,
    input logic                [abq_pkg::LANES-1:0][abq_pkg::DECOY_CLASS_W-1:0] slot_class,
    input logic                                                                 frame_start,
    input logic                                                                 restart,
    input logic                                                                 reconfig,
    input logic                                                                 run,
    input abq_pkg::decoy_cfg_t                                                  cfg,

    // Entry of the closed frame
    output logic push,
    output abq_decoy_pkg::entry_kind_e entry_kind,
    output logic entry_whole,
    output logic entry_reconfig,
    output logic entry_qualify,
    output logic [abq_pkg::DECOY_FRAMES_W-1:0] entry_frames,
    output logic [NUMBER_W-1:0] entry_number,
    output logic [abq_decoy_pkg::RECORD_COUNTS-1:0][FRAME_COUNT_W-1:0] entry_counts
);
  import abq_pkg::*;
  import abq_decoy_pkg::*;

  localparam logic [FRAME_COUNT_W-1:0] COUNT_LIMIT = '1;

  typedef logic [RECORD_COUNTS-1:0][FRAME_COUNT_W-1:0] counts_t;
  typedef logic [RECORD_COUNTS-1:0][1:0] increments_t;

  // Frame in progress
  logic in_frame;
  logic [NUMBER_W-1:0] number;
  decoy_cfg_t frame_cfg;
  logic broken;
  counts_t counts;
  logic run_seen;

  // Detection records of the cycle
  increments_t increments;
  logic unlocked_seen;

  always_comb begin
    increments = '0;
    unlocked_seen = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      logic data_input;
      data_input = word[lane][REC_INPUT_LSB+:INPUT_W] < INPUT_W'(NUM_DATA_INPUTS);
      if (valid[lane] && !frame_start && data_input) begin
        if (covered[lane]) begin
          increments[slot_class[lane]] += 2'd1;
        end else begin
          increments[RECORD_UNCOVERED] += 2'd1;
        end
        unlocked_seen |= word[lane][REC_FLAGS_LSB+FLAG_UNLOCKED];
      end
    end
  end

  // Saturating counts and the limit
  counts_t counts_next;
  logic at_limit;

  always_comb begin
    at_limit = 1'b0;
    for (int index = 0; index < RECORD_COUNTS; index++) begin
      logic [FRAME_COUNT_W:0] sum;
      sum = {1'b0, counts[index]} + (FRAME_COUNT_W + 1)'(increments[index]);
      counts_next[index] = sum > {1'b0, COUNT_LIMIT} ? COUNT_LIMIT : sum[FRAME_COUNT_W-1:0];
      at_limit |= counts[index] == COUNT_LIMIT;
    end
  end

  // Frame start fields
  logic start_realign;
  logic start_unlocked;
  logic [NUMBER_W-1:0] start_number;
  logic run_fall;

  assign start_realign = word[0][REC_FLAGS_LSB+FRAME_FLAG_REALIGN];
  assign start_unlocked = word[0][REC_FLAGS_LSB+FLAG_UNLOCKED];
  assign start_number = word[0][NUMBER_W-1:0];
  assign run_fall = run_seen && !run;

  // Entries
  assign push = frame_start || run_fall;
  assign entry_reconfig = frame_start && reconfig;
  assign entry_qualify = frame_cfg.qualify;
  assign entry_frames = frame_cfg.frames;
  assign entry_number = number;
  assign entry_counts = counts;

  always_comb begin
    if (!frame_start) begin
      entry_kind = ENTRY_END;
    end else if (in_frame) begin
      entry_kind = ENTRY_FRAME;
    end else begin
      entry_kind = ENTRY_NONE;
    end
  end

  assign entry_whole = frame_start && in_frame && frame_cfg.enable && !broken && !at_limit
      && !start_realign && !restart && !start_unlocked;

  // Frame state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_frame <= 1'b0;
      run_seen <= 1'b0;
      number <= '0;
      frame_cfg <= DECOY_CFG_RESET;
      broken <= 1'b0;
      counts <= '0;
    end else begin
      run_seen <= run;
      if (frame_start) begin
        in_frame <= 1'b1;
        number <= start_number;
        frame_cfg <= cfg;
        broken <= start_unlocked;
        counts <= '0;
      end else if (run_fall) begin
        in_frame <= 1'b0;
        broken   <= 1'b0;
        counts   <= '0;
      end else if (in_frame) begin
        broken <= broken || unlocked_seen;
        counts <= counts_next;
      end
    end
  end

endmodule
