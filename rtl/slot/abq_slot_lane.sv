// Lanes of the slot map: maps COUNT times at once onto the slot grid of the
// two held epochs in five cycles. The first cycle takes each time against
// both epochs in two 30-bit halves, the second finishes the range test from
// the halves and picks the newer epoch that is not after the time, then dt x R
// runs as four 18 x 8 products and two sums split at the phase LSB, and the
// last cycle adds the carry, splits slot and phase and carries into the epoch
// serial number. A time that saw no epoch but equals epoch 0 once that is held
// in the last cycle goes to slot 0 of epoch 0.
module abq_slot_lane #(
    parameter int unsigned COUNT = 1,
    parameter int unsigned TAG_W = 1
) (
    input logic clk,
    input logic rst_n,

    // Select cycle
    input logic           [COUNT-1:0]                      in_valid,
    input logic           [COUNT-1:0][abq_pkg::TIME_W-1:0] in_time,
    input logic           [COUNT-1:0][          TAG_W-1:0] in_tag,
    input abq_pkg::time_t                                  epoch_new,
    input abq_pkg::time_t                                  epoch_old,
    input logic                                            restart,

    // One cycle later, registered by the caller with the epochs above
    input abq_slot_pkg::epoch_pair_t pair,

    // Epoch 0 as held in the last cycle
    input abq_slot_pkg::first_epoch_t first,

    // Mapped, five cycles after the select cycle
    output logic               [COUNT-1:0]                       out_valid,
    output abq_slot_pkg::pos_t [COUNT-1:0]                       out_pos,
    output logic               [COUNT-1:0][abq_pkg::PHASE_W-1:0] out_phase,
    output logic               [COUNT-1:0]                       out_covered,
    output logic               [COUNT-1:0]                       out_unlocked,
    output logic               [COUNT-1:0]                       out_tie,
    output logic               [COUNT-1:0][           TAG_W-1:0] out_tag
);
  import abq_pkg::*;
  import abq_slot_pkg::*;

  localparam int unsigned LOW_W = TIME_W / 2;
  localparam int unsigned HIGH_W = TIME_W - LOW_W;
  localparam int unsigned DIGIT_W = 8;
  localparam int unsigned DIGITS = RECIP_W / DIGIT_W;
  localparam int unsigned DIGIT_PRODUCT_W = DT_W + DIGIT_W;
  localparam int unsigned TOP_W = PRODUCT_W - PRODUCT_PHASE_LSB;
  localparam int unsigned BOTTOM_W = PRODUCT_PHASE_LSB + 2;
  localparam int unsigned CARRY_W = BOTTOM_W - PRODUCT_PHASE_LSB;
  localparam int unsigned SLOT_BITS = PRODUCT_W - PRODUCT_SLOT_LSB;
  localparam int unsigned STAGES = 3;

  // The halves rebuild the full 60-bit difference: its upper half is
  // high - borrow, its lower half is low
  function automatic logic before_epoch(input logic [LOW_W:0] low, input logic [HIGH_W-1:0] high);
    return high[HIGH_W-1] ^ (low[LOW_W] && high[HIGH_W-2:0] == '0);
  endfunction

  function automatic logic fits_dt(input logic [LOW_W:0] low, input logic [HIGH_W-1:0] high);
    return low[LOW_W-1:DT_W] == '0 && high == HIGH_W'(low[LOW_W]);
  endfunction

  for (genvar lane = 0; lane < COUNT; lane++) begin : g_lane
    // Select cycle: time since each held epoch, in halves with the borrow
    logic valid_a;
    logic [LOW_W:0] low_new;
    logic [LOW_W:0] low_old;
    logic [HIGH_W-1:0] high_new;
    logic [HIGH_W-1:0] high_old;
    logic [TAG_W-1:0] tag_a;
    time_t time_a;
    logic waiting_a;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        valid_a <= 1'b0;
      end else begin
        valid_a <= in_valid[lane];
      end
      low_new <= {1'b0, in_time[lane][LOW_W-1:0]} - {1'b0, epoch_new[LOW_W-1:0]};
      low_old <= {1'b0, in_time[lane][LOW_W-1:0]} - {1'b0, epoch_old[LOW_W-1:0]};
      high_new <= in_time[lane][TIME_W-1:LOW_W] - epoch_new[TIME_W-1:LOW_W];
      high_old <= in_time[lane][TIME_W-1:LOW_W] - epoch_old[TIME_W-1:LOW_W];
      tag_a <= in_tag[lane];
      time_a <= in_time[lane];
      waiting_a <= !restart;
    end

    // Epoch choice and the range of dt
    logic use_new;
    logic use_old;
    logic covered;
    logic [SERIAL_W-1:0] serial;
    servo_state_e state;

    assign use_new = pair.new_valid && !before_epoch(low_new, high_new);
    assign use_old = !use_new && pair.old_valid && !before_epoch(low_old, high_old);
    assign covered = use_new ? fits_dt(low_new, high_new) : use_old && fits_dt(low_old, high_old);
    assign state   = use_new ? pair.new_state : pair.old_state;

    // An uncovered event belongs just before the epoch it was compared with
    always_comb begin
      if (use_new || !pair.old_valid) begin
        serial = pair.new_valid ? pair.new_serial : '0;
      end else begin
        serial = pair.old_serial;
      end
    end

    // Times that saw no epoch wait for epoch 0 until the last cycle, unless
    // a restart comes first
    logic [STAGES-1:0] valid_pipe;
    logic [STAGES-1:0][TAG_W-1:0] tag_pipe;
    logic [STAGES-1:0][SERIAL_W-1:0] serial_pipe;
    logic [STAGES-1:0] covered_pipe;
    logic [STAGES-1:0] unlocked_pipe;
    logic [STAGES-1:0][TIME_W-1:0] time_pipe;
    logic [STAGES-1:0] waiting_pipe;
    logic [DT_W-1:0] dt;
    logic [RECIP_W-1:0] recip;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        valid_pipe <= '0;
      end else begin
        valid_pipe <= {valid_pipe[STAGES-2:0], valid_a};
      end
      tag_pipe <= {tag_pipe[STAGES-2:0], tag_a};
      serial_pipe <= {serial_pipe[STAGES-2:0], serial};
      covered_pipe <= {covered_pipe[STAGES-2:0], covered};
      unlocked_pipe <= {unlocked_pipe[STAGES-2:0], !covered || !servo_is_locked(state)};
      time_pipe <= {time_pipe[STAGES-2:0], time_a};
      waiting_pipe <= {
        waiting_pipe[STAGES-2:0] & {(STAGES - 1) {!restart}},
        waiting_a && !pair.new_valid && !restart
      };

      // Operands
      dt <= use_new ? low_new[DT_W-1:0] : low_old[DT_W-1:0];
      recip <= use_new ? pair.new_recip : pair.old_recip;
    end

    // Digit products
    logic [DIGITS-1:0][DIGIT_PRODUCT_W-1:0] digit_product;

    always_ff @(posedge clk) begin
      for (int digit = 0; digit < DIGITS; digit++) begin
        digit_product[digit] <= dt * recip[digit*DIGIT_W+:DIGIT_W];
      end
    end

    // Sums below and from the phase LSB; only the carry of the lower is kept
    logic [BOTTOM_W-1:0] bottom_sum;
    logic [TOP_W-1:0] top_sum;
    logic [CARRY_W-1:0] carry;
    logic [TOP_W-1:0] top;
    logic [SERIAL_W-1:0] serial_up;
    logic [SERIAL_W-1:0] serial_down;

    always_comb begin
      bottom_sum = '0;
      top_sum = '0;
      for (int digit = 0; digit < DIGITS; digit++) begin
        logic [PRODUCT_W-1:0] term;
        term = PRODUCT_W'(digit_product[digit]) << (digit * DIGIT_W);
        bottom_sum += BOTTOM_W'(term[PRODUCT_PHASE_LSB-1:0]);
        top_sum += term[PRODUCT_W-1:PRODUCT_PHASE_LSB];
      end
    end

    always_ff @(posedge clk) begin
      carry <= bottom_sum[BOTTOM_W-1-:CARRY_W];
      top <= top_sum;
      serial_up <= serial_pipe[STAGES-2] + 1'b1;
      serial_down <= serial_pipe[STAGES-2] - 1'b1;
    end

    // Slot, phase and carry
    logic [TOP_W-1:0] product;
    logic [SLOT_BITS-1:0] slot;
    logic tie;

    assign product = top + TOP_W'(carry);
    assign slot = product[TOP_W-1-:SLOT_BITS];
    assign tie = waiting_pipe[STAGES-1] && first.valid && time_pipe[STAGES-1] == first.epoch;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        out_valid[lane] <= 1'b0;
      end else begin
        out_valid[lane] <= valid_pipe[STAGES-1];
      end
      out_tag[lane] <= tag_pipe[STAGES-1];
      out_tie[lane] <= tie;
      out_covered[lane] <= covered_pipe[STAGES-1] || tie;
      out_unlocked[lane] <= tie ? !servo_is_locked(first.state) : unlocked_pipe[STAGES-1];
      if (tie) begin
        out_pos[lane]   <= '0;
        out_phase[lane] <= '0;
      end else if (covered_pipe[STAGES-1]) begin
        out_pos[lane] <= {
          slot[SLOT_IN_PILOT_W] ? serial_up : serial_pipe[STAGES-1], slot[SLOT_IN_PILOT_W-1:0]
        };
        out_phase[lane] <= product[PHASE_W-1:0];
      end else begin
        out_pos[lane]   <= {serial_down, {SLOT_IN_PILOT_W{1'b1}}};
        out_phase[lane] <= '0;
      end
    end
  end

endmodule
