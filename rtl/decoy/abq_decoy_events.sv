// Tap side of the decoy counters. The closed groups from the sifting unit are
// delayed by a fixed number of cycles, so that frame sync's verdict on a
// window is always in before its last frame is judged, and counted by class,
// basis and kind. A frame start or run end on the tap takes the oldest entry
// of the record side and hands the frame, now with all 17 counts, to the
// judge.
module abq_decoy_events #(
    parameter int unsigned FRAME_COUNT_W = 16,
    parameter int unsigned TAP_DELAY = 3,
    parameter int unsigned NUMBER_W = abq_pkg::FRAME_W
) (
    input logic clk,
    input logic rst_n,

    // Sifting tap
    input logic [abq_pkg::LANES-1:0]                             tap_valid,
    input logic [abq_pkg::LANES-1:0][                       1:0] tap_kind,
    input logic [abq_pkg::LANES-1:0][abq_pkg::DECOY_CLASS_W-1:0] tap_class,
    input logic [abq_pkg::LANES-1:0]                             tap_basis,
    input logic                                                  tap_frame_start,
    input logic                                                  tap_run_end,

    // Oldest entry of the record side
    output logic pop,
    input logic head_valid,
    input abq_decoy_pkg::entry_kind_e head_kind,
    input logic head_whole,
    input logic head_reconfig,
    input logic head_qualify,
    input logic [abq_pkg::DECOY_FRAMES_W-1:0] head_frames,
    input logic [NUMBER_W-1:0] head_number,
    input logic [abq_decoy_pkg::RECORD_COUNTS-1:0][FRAME_COUNT_W-1:0] head_counts,

    // Completed frame
    output logic done_valid,
    output abq_decoy_pkg::entry_kind_e done_kind,
    output logic done_whole,
    output logic done_reconfig,
    output logic done_qualify,
    output logic [abq_pkg::DECOY_FRAMES_W-1:0] done_frames,
    output logic [NUMBER_W-1:0] done_number,
    output logic [abq_pkg::DECOY_COUNTERS-1:0][FRAME_COUNT_W-1:0] done_counts,

    output logic pending
);
  import abq_pkg::*;
  import abq_decoy_pkg::*;

  localparam logic [FRAME_COUNT_W-1:0] COUNT_LIMIT = '1;
  localparam int unsigned MULTI0 = 2 * DECOY_CLASSES;

  typedef struct packed {
    logic [LANES-1:0] valid;
    logic [LANES-1:0][1:0] kind;
    logic [LANES-1:0][DECOY_CLASS_W-1:0] slot_class;
    logic [LANES-1:0] basis;
    logic frame_start;
    logic run_end;
  } tap_t;

  // Fixed delay of at least one cycle
  tap_t incoming;
  tap_t held[TAP_DELAY];
  tap_t delayed;
  logic [TAP_DELAY-1:0] held_busy;

  assign incoming = '{
          valid: tap_valid,
          kind: tap_kind,
          slot_class: tap_class,
          basis: tap_basis,
          frame_start: tap_frame_start,
          run_end: tap_run_end
      };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < TAP_DELAY; stage++) begin
        held[stage].valid <= '0;
        held[stage].frame_start <= 1'b0;
        held[stage].run_end <= 1'b0;
      end
    end else begin
      held[0].valid <= incoming.valid;
      held[0].frame_start <= incoming.frame_start;
      held[0].run_end <= incoming.run_end;
      for (int stage = 1; stage < TAP_DELAY; stage++) begin
        held[stage].valid <= held[stage-1].valid;
        held[stage].frame_start <= held[stage-1].frame_start;
        held[stage].run_end <= held[stage-1].run_end;
      end
    end
    held[0].kind <= incoming.kind;
    held[0].slot_class <= incoming.slot_class;
    held[0].basis <= incoming.basis;
    for (int stage = 1; stage < TAP_DELAY; stage++) begin
      held[stage].kind <= held[stage-1].kind;
      held[stage].slot_class <= held[stage-1].slot_class;
      held[stage].basis <= held[stage-1].basis;
    end
  end

  assign delayed = held[TAP_DELAY-1];

  always_comb begin
    for (int stage = 0; stage < TAP_DELAY; stage++) begin
      held_busy[stage] = held[stage].valid != '0 || held[stage].frame_start || held[stage].run_end;
    end
  end

  // Groups of the cycle: EVENT by basis and class, MULTI by class
  logic [EVENT_COUNTS-1:0][1:0] increments;

  always_comb begin
    increments = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      int unsigned event_slot;
      int unsigned multi_slot;
      event_slot = DECOY_CLASSES * int'(delayed.basis[lane]) + int'(delayed.slot_class[lane]);
      multi_slot = MULTI0 + int'(delayed.slot_class[lane]);
      if (delayed.valid[lane]) begin
        if (delayed.kind[lane] == TAP_CODE_EVENT || delayed.kind[lane] == TAP_CODE_SQUASHED) begin
          increments[event_slot] += 2'd1;
        end
        if (delayed.kind[lane] == TAP_CODE_SQUASHED || delayed.kind[lane] == TAP_CODE_DROPPED) begin
          increments[multi_slot] += 2'd1;
        end
      end
    end
  end

  // Event counts of the frame on the tap
  logic [EVENT_COUNTS-1:0][FRAME_COUNT_W-1:0] events;
  logic [EVENT_COUNTS-1:0][FRAME_COUNT_W-1:0] events_next;
  logic events_full;
  logic closing;

  always_comb begin
    events_full = 1'b0;
    for (int index = 0; index < EVENT_COUNTS; index++) begin
      logic [FRAME_COUNT_W:0] sum;
      sum = {1'b0, events[index]} + (FRAME_COUNT_W + 1)'(increments[index]);
      events_next[index] = sum > {1'b0, COUNT_LIMIT} ? COUNT_LIMIT : sum[FRAME_COUNT_W-1:0];
      events_full |= events_next[index] == COUNT_LIMIT;
    end
  end

  assign closing = delayed.frame_start || delayed.run_end;
  assign pop = closing;

  always_ff @(posedge clk) begin
    if (!rst_n || closing) begin
      events <= '0;
    end else begin
      events <= events_next;
    end
  end

  // Completed frame
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
    end else begin
      done_valid <= closing && head_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (closing) begin
      done_kind <= head_kind;
      done_whole <= head_whole && !events_full;
      done_reconfig <= head_reconfig;
      done_qualify <= head_qualify;
      done_frames <= head_frames;
      done_number <= head_number;
      for (int index = 0; index < RECORD_COUNTS; index++) begin
        done_counts[record_index(index)] <= head_counts[index];
      end
      for (int index = 0; index < EVENT_COUNTS; index++) begin
        done_counts[event_index(index)] <= events_next[index];
      end
    end
  end

  assign pending = held_busy != '0;

endmodule
