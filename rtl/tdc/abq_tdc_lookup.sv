// Table lookup and dead-time mask of one input.
// The table reads its active bank at the hit's code, and we subtract the
// entry from the capture edge and add the input's skew, which borrows from
// the coarse count when the edge fell past the period end. The dead-time mask
// then works on the full-resolution time, five stages after raw.valid.
module abq_tdc_lookup (
    input logic clk,
    input logic rst_n,
    input logic event_valid,
    input abq_pkg::raw_event_t event_hit,
    output logic [abq_pkg::TABLE_ADDR_W-1:0] read_addr,
    input logic entry_bank,
    input logic [abq_pkg::TABLE_W-1:0] entry,
    input logic signed [abq_pkg::SKEW_W-1:0] skew,
    input logic [abq_pkg::DEAD_TIME_W-1:0] dead_time,
    input logic enable_at_take,
    output logic timed_valid,
    output abq_pkg::timed_event_t timed_event,
    output logic dead_time_drop,
    output logic busy
);
  import abq_pkg::*;

  localparam int unsigned OFFSET_W = SKEW_W + 1;
  localparam logic [GAP_W-1:0] GAP_MAX = '1;

  localparam int unsigned SPLIT_W = 12;

  // The distance splits where the gap ends: bits below NEAR_W of the time
  // difference give the fine bits and the gap, and the bits above only need
  // to be zero or not
  localparam int unsigned NEAR_W = FINE_W + GAP_W;
  localparam int unsigned FAR_W = TIME_W - NEAR_W;

  typedef logic signed [OFFSET_W-1:0] offset_t;
  typedef logic signed [SPLIT_W+1:0] coarse_low_t;

  logic read_valid;
  logic [CODE_W-1:0] read_code;
  coarse_t read_coarse;

  logic offset_valid;
  logic offset_bank;
  logic [CODE_W-1:0] offset_code;
  coarse_t offset_coarse;
  offset_t offset;

  coarse_low_t coarse_low_step;
  logic [COARSE_W-SPLIT_W-1:0] coarse_high_step;

  logic stamp_valid;
  logic stamp_bank;
  logic [CODE_W-1:0] stamp_code;
  time_t stamp_time;

  logic decide_valid;
  logic decide_bank;
  logic [CODE_W-1:0] decide_code;
  time_t decide_time;

  logic have_last;
  time_t last_time;
  logic [FAR_W-1:0] last_far_next;
  logic [NEAR_W:0] near_diff;
  logic far_same;
  logic far_next;
  logic [GAP_W-1:0] cycles_near;
  logic cycles_far;
  logic [DEAD_TIME_W-1:0] dead_cycles;
  logic far_enough;
  logic accept;
  logic [GAP_W-1:0] gap;

  logic timed_valid_q;
  logic dead_time_drop_q;
  timed_event_t timed_event_q;

  // Stage 0: table address
  assign read_addr = (event_hit.code == '0) ? '0 : TABLE_ADDR_W'(event_hit.code - 1'b1);

  // Stage 1: entry of the bank that was read, from the table
  always_ff @(posedge clk) begin
    read_code   <= event_hit.code;
    read_coarse <= event_hit.coarse;
  end

  // Stage 2: skew minus entry
  always_ff @(posedge clk) begin
    offset_bank <= entry_bank;
    offset_code <= read_code;
    offset_coarse <= read_coarse;
    offset <= OFFSET_W'(skew) - offset_t'({1'b0, entry});
  end

  // Stage 3: full-resolution time
  //
  // The offset moves the coarse count by -3 to +1 periods. We add that step
  // to the low coarse bits only and let their carry or borrow pick the upper
  // bits ready incremented or decremented, to keep the 48-bit carry out of
  // the stage.
  always_comb begin
    coarse_low_step = coarse_low_t'({2'b00, offset_coarse[SPLIT_W-1:0]}) +
        coarse_low_t'($signed(offset[OFFSET_W-1:FINE_W]));
    if (coarse_low_step[SPLIT_W+1]) begin
      coarse_high_step = offset_coarse[COARSE_W-1:SPLIT_W] - 1'b1;
    end else if (coarse_low_step[SPLIT_W]) begin
      coarse_high_step = offset_coarse[COARSE_W-1:SPLIT_W] + 1'b1;
    end else begin
      coarse_high_step = offset_coarse[COARSE_W-1:SPLIT_W];
    end
  end

  always_ff @(posedge clk) begin
    stamp_bank <= offset_bank;
    stamp_code <= offset_code;
    stamp_time <= {coarse_high_step, coarse_low_step[SPLIT_W-1:0], offset[FINE_W-1:0]};
  end

  // Stage 4: distance to the last accepted event, in whole cycles
  //
  // A full 60-bit difference missed the clock. Only its gap bits are used
  // as they are, and of the bits above only whether they are zero, so we
  // subtract the low bits alone and compare the high bits of the new time
  // with those of the last time and of the last time plus one, which is
  // ready from the update. The borrow of the low bits picks the compare.
  assign near_diff = {1'b0, stamp_time[NEAR_W-1:0]} - {1'b0, last_time[NEAR_W-1:0]};
  assign far_same = stamp_time[TIME_W-1:NEAR_W] == last_time[TIME_W-1:NEAR_W];
  assign far_next = stamp_time[TIME_W-1:NEAR_W] == last_far_next;

  always_ff @(posedge clk) begin
    decide_bank <= stamp_bank;
    decide_code <= stamp_code;
    decide_time <= stamp_time;
    cycles_near <= near_diff[NEAR_W-1:FINE_W];
    cycles_far  <= near_diff[NEAR_W] ? !far_next : !far_same;
  end

  // Stage 5: dead-time mask and gap
  assign dead_cycles = (dead_time < DEAD_TIME_W'(DEAD_TIME_FLOOR)) ?
      DEAD_TIME_W'(DEAD_TIME_FLOOR) : dead_time;
  assign far_enough = cycles_far || (|cycles_near[GAP_W-1:DEAD_TIME_W])
      || (cycles_near[DEAD_TIME_W-1:0] >= dead_cycles);
  assign accept = !have_last || far_enough;

  always_comb begin
    if (!have_last || cycles_far) begin
      gap = GAP_MAX;
    end else begin
      gap = cycles_near;
    end
  end

  // The distance is taken one stage ahead of the decision that updates
  // last_time. An event two cycles behind another still sees that update,
  // and the two-cycle floor of the front end guarantees the spacing.
  always_ff @(posedge clk) begin
    if (decide_valid && accept) begin
      last_time     <= decide_time;
      last_far_next <= decide_time[TIME_W-1:NEAR_W] + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    timed_event_q.time_stamp <= decide_time;
    timed_event_q.code <= decide_code;
    timed_event_q.gap <= gap;
    timed_event_q.bank <= decide_bank;
  end

  // Valid bits and history
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
      offset_valid <= 1'b0;
      stamp_valid <= 1'b0;
      decide_valid <= 1'b0;
      have_last <= 1'b0;
      timed_valid_q <= 1'b0;
      dead_time_drop_q <= 1'b0;
    end else begin
      read_valid <= event_valid;
      offset_valid <= read_valid;
      stamp_valid <= offset_valid;
      decide_valid <= stamp_valid;
      timed_valid_q <= decide_valid && accept;
      dead_time_drop_q <= decide_valid && !accept;
      if (!enable_at_take) begin
        have_last <= 1'b0;
      end else if (decide_valid && accept) begin
        have_last <= 1'b1;
      end
    end
  end

  assign timed_valid = timed_valid_q;
  assign timed_event = timed_event_q;
  assign dead_time_drop = dead_time_drop_q;
  assign busy = read_valid || offset_valid || stamp_valid || decide_valid || timed_valid_q;

endmodule
