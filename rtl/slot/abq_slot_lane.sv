// One lane of the slot map: maps a time onto the slot grid of the two held
// epochs in five cycles. The first cycle takes the time against both epochs,
// the second picks the newer epoch that is not after it, then dt x R runs as
// a three-stage 18 x 32 multiply and the last cycle splits the product into
// slot and phase with the carry into the epoch serial number.
module abq_slot_lane #(
    parameter int unsigned TAG_W = 1
) (
    input logic clk,
    input logic rst_n,

    // Select cycle
    input logic                       in_valid,
    input abq_pkg::time_t             in_time,
    input logic           [TAG_W-1:0] in_tag,
    input abq_pkg::time_t             epoch_new,
    input abq_pkg::time_t             epoch_old,

    // One cycle later, registered by the caller with the epochs above
    input abq_slot_pkg::epoch_pair_t pair,

    // Mapped, five cycles after the select cycle
    output logic                                      out_valid,
    output abq_slot_pkg::pos_t                        out_pos,
    output logic               [abq_pkg::PHASE_W-1:0] out_phase,
    output logic                                      out_covered,
    output logic                                      out_unlocked,
    output logic               [           TAG_W-1:0] out_tag
);
  import abq_pkg::*;
  import abq_slot_pkg::*;

  localparam int unsigned HALF_W = RECIP_W / 2;
  localparam int unsigned PARTIAL_W = DT_W + HALF_W;
  localparam int unsigned STAGES = 3;

  // Select cycle: time since each held epoch
  logic valid_a;
  time_t since_new;
  time_t since_old;
  logic [TAG_W-1:0] tag_a;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_a <= 1'b0;
    end else begin
      valid_a <= in_valid;
    end
    since_new <= in_time - epoch_new;
    since_old <= in_time - epoch_old;
    tag_a <= in_tag;
  end

  // Epoch choice and the range of dt
  logic use_new;
  logic use_old;
  time_t since;
  logic covered;
  logic [SERIAL_W-1:0] serial;
  servo_state_e state;

  assign use_new = pair.new_valid && !since_new[TIME_W-1];
  assign use_old = !use_new && pair.old_valid && !since_old[TIME_W-1];
  assign since   = use_new ? since_new : since_old;
  assign covered = (use_new || use_old) && since[TIME_W-1:DT_W] == '0;
  assign state   = use_new ? pair.new_state : pair.old_state;

  // An uncovered event belongs just before the epoch it was compared with
  always_comb begin
    if (use_new || !pair.old_valid) begin
      serial = pair.new_valid ? pair.new_serial : '0;
    end else begin
      serial = pair.old_serial;
    end
  end

  logic [STAGES-1:0] valid_pipe;
  logic [STAGES-1:0][TAG_W-1:0] tag_pipe;
  logic [DT_W-1:0] dt;
  logic [RECIP_W-1:0] recip;
  logic [STAGES-1:0][SERIAL_W-1:0] serial_pipe;
  logic [STAGES-1:0] covered_pipe;
  logic [STAGES-1:0] unlocked_pipe;
  logic [PARTIAL_W-1:0] partial_low;
  logic [PARTIAL_W-1:0] partial_high;
  // Bits below the phase only carry into it
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PRODUCT_W-1:0] sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PRODUCT_W-1:PRODUCT_PHASE_LSB] product;

  assign sum = PRODUCT_W'(partial_low) + (PRODUCT_W'(partial_high) << HALF_W);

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

    // Operands
    dt <= since[DT_W-1:0];
    recip <= use_new ? pair.new_recip : pair.old_recip;

    // Partial products
    partial_low <= dt * recip[HALF_W-1:0];
    partial_high <= dt * recip[RECIP_W-1:HALF_W];

    // Sum
    product <= sum[PRODUCT_W-1:PRODUCT_PHASE_LSB];
  end

  // Slot, phase and carry
  logic [PRODUCT_W-PRODUCT_SLOT_LSB-1:0] slot;

  assign slot = product[PRODUCT_W-1:PRODUCT_SLOT_LSB];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= valid_pipe[STAGES-1];
    end
    out_tag <= tag_pipe[STAGES-1];
    out_covered <= covered_pipe[STAGES-1];
    out_unlocked <= unlocked_pipe[STAGES-1];
    if (covered_pipe[STAGES-1]) begin
      out_pos <= {
        serial_pipe[STAGES-1] + SERIAL_W'(slot[SLOT_IN_PILOT_W]), slot[SLOT_IN_PILOT_W-1:0]
      };
      out_phase <= product[PRODUCT_SLOT_LSB-1-:PHASE_W];
    end else begin
      out_pos   <= {serial_pipe[STAGES-1] - 1'b1, {SLOT_IN_PILOT_W{1'b1}}};
      out_phase <= '0;
    end
  end

endmodule
