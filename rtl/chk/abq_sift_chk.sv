// Assertions on the sifting unit: the output queue, the output lanes, the
// pass-through, busy, the run state, the decoy tap, and that packing and the
// queue lose, duplicate and reorder nothing
module abq_sift_chk #(
    parameter  int unsigned COUNT_W = abq_pkg::SIFT_COUNTER_W,
    parameter  int unsigned DEPTH   = abq_sift_pkg::QUEUE_DEPTH,
    localparam int unsigned FILL_W  = $clog2(DEPTH) + 1
) (
    input logic clk,
    input logic rst_n,
    input logic bypass,
    input logic holding,
    input logic busy,
    input logic take,
    input logic group_open,
    input logic word_open,
    input logic [abq_pkg::SIFT_COUNT_W:0] word_events,
    input abq_sift_pkg::grouped_t grouped,
    input logic [abq_sift_pkg::QUEUE_PORTS-1:0] push_valid,
    input abq_sift_pkg::queue_entry_t [abq_sift_pkg::QUEUE_PORTS-1:0] push_entry,
    input logic [FILL_W-1:0] fill,
    input logic [abq_sift_pkg::QUEUE_PORTS-1:0] write_valid,
    input logic [abq_pkg::LANES-1:0] pop_valid,
    input abq_pkg::record_t [abq_pkg::LANES-1:0] pop_word,
    input logic run_gap,
    input logic [abq_pkg::LANES-1:0] in_valid,
    input abq_pkg::record_t [abq_pkg::LANES-1:0] in_word,
    input logic in_frame_start,
    input logic in_run,
    input logic [abq_pkg::LANES-1:0] out_valid,
    input abq_pkg::record_t [abq_pkg::LANES-1:0] out_word,
    input logic out_frame_start,
    input logic out_run,
    input logic in_run_end,
    input abq_sift_pkg::tap_group_t [abq_pkg::LANES-1:0] tap_groups,
    input logic tap_frame_start,
    input logic tap_run_end,
    input abq_sift_pkg::increments_t closed_counts,
    input logic [abq_pkg::SIFT_COUNTERS-1:0][abq_pkg::SIFT_COUNTER_W-1:0] running_count
);
  import abq_pkg::*;
  import abq_sift_pkg::*;

  localparam int unsigned TALLY_W = 16;

  function automatic int unsigned ones(input logic [QUEUE_PORTS-1:0] bits);
    int unsigned total;
    total = 0;
    for (int k = 0; k < QUEUE_PORTS; k++) total += int'(bits[k]);
    return total;
  endfunction

  // Words written into the queue and sent this cycle
  int unsigned written;
  int unsigned popped;

  assign written = ones(write_valid);
  assign popped = int'(pop_valid[0]) + int'(pop_valid[1]);

  queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) int'(fill) + written - popped <= DEPTH)
  else $error("sift: output queue overflows");

  pushes_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid inside {4'b0000, 4'b0001, 4'b0011, 4'b0111, 4'b1111})
  else $error("sift: queue ports not filled in order");

  pops_only_while_holding :
  assert property (@(posedge clk) disable iff (!rst_n) |pop_valid |-> holding)
  else $error("sift: the queue popped while the unit counted as empty");

  lane_order :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid[1] |-> out_valid[0])
  else $error("sift: lane 1 valid without lane 0");

  frame_start_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_frame_start |-> out_valid == 2'b11 && out_word[0][REC_INPUT_LSB+:INPUT_W] == REC_CODE_FRAME
      && out_word[1][REC_INPUT_LSB+:INPUT_W] == REC_CODE_FRAME)
  else $error("sift: frame start not whole on both lanes");

  frame_start_flagged :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid[0] && out_word[0][REC_INPUT_LSB+:INPUT_W] == REC_CODE_FRAME
      && !out_word[0][REC_FLAGS_LSB+FRAME_FLAG_SECOND] |-> out_frame_start)
  else $error("sift: a frame start left without frame_start");

  bypass_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && $past(bypass) |-> out_valid == $past(in_valid)
      && out_frame_start == $past(in_frame_start)
      && (!out_valid[0] || out_word[0] == $past(in_word[0]))
      && (!out_valid[1] || out_word[1] == $past(in_word[1])))
  else $error("sift: the pass-through changed a record or took other than one cycle");

  idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      !busy |-> fill == '0 && !group_open && !word_open && !holding)
  else $error("sift: not busy while holding a group, word or queued word");

  // Run state: records only within a run at both ends, an end of run comes
  // in a cycle of its own and lasts two cycles, and the output falls only
  // with the unit empty or in the gap after the run's last word
  in_records_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) |in_valid |-> in_run)
  else $error("sift: a record arrived with the run state low");

  in_run_low_two_cycles :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && $past(rst_n, 2) && $past(in_run, 2) && !$past(in_run) |-> !in_run)
  else $error("sift: the run state at the input rose again after one cycle");

  out_records_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) |out_valid |-> out_run)
  else $error("sift: a word left with the run state low");

  out_falls_after_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && $past(out_run) && !out_run |-> $past(fill) == '0 || $past(run_gap))
  else $error("sift: the run state fell with words of the run still queued");

  gap_holds_back :
  assert property (@(posedge clk) disable iff (!rst_n) run_gap |-> pop_valid == '0)
  else $error("sift: a word left in the gap after a run");

  // Decoy tap: groups fill lane 0 first, each frame start and end of run
  // reaches it three cycles after the input, and its groups are the ones
  // counted, by outcome and by the basis of their events
  logic [2:0] tap_due_frame_start;
  logic [2:0] tap_due_run_end;
  logic [2:0] tap_due_known;
  int unsigned tap_events;
  int unsigned tap_squashed;
  int unsigned tap_dropped;
  int unsigned tap_basis_one;
  int unsigned counted_events;
  int unsigned counted_basis_one;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tap_due_known <= '0;
    end else begin
      tap_due_known <= {tap_due_known[1:0], 1'b1};
    end
    tap_due_frame_start <= {tap_due_frame_start[1:0], in_frame_start};
    tap_due_run_end <= {tap_due_run_end[1:0], in_run_end};
  end

  always_comb begin
    tap_events = 0;
    tap_squashed = 0;
    tap_dropped = 0;
    tap_basis_one = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (tap_groups[lane].valid) begin
        tap_events += int'(tap_groups[lane].kind != TAP_CODE_DROPPED);
        tap_squashed += int'(tap_groups[lane].kind == TAP_CODE_SQUASHED);
        tap_dropped += int'(tap_groups[lane].kind == TAP_CODE_DROPPED);
        tap_basis_one += int'(tap_groups[lane].kind != TAP_CODE_DROPPED && tap_groups[lane].basis);
      end
    end
    counted_events = 0;
    for (int index = SIFT_CNT_EVENTS0; index < SIFT_CNT_EVENTS0 + 4; index++) begin
      counted_events += int'(closed_counts[index]);
    end
    counted_basis_one = int'(closed_counts[SIFT_CNT_EVENTS0+2])
        + int'(closed_counts[SIFT_CNT_EVENTS0+3]);
  end

  tap_lane_order :
  assert property (@(posedge clk) disable iff (!rst_n) tap_groups[1].valid |-> tap_groups[0].valid)
  else $error("sift: tap lane 1 valid without lane 0");

  tap_kind_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!tap_groups[0].valid || tap_groups[0].kind != 2'd3)
      && (!tap_groups[1].valid || tap_groups[1].kind != 2'd3))
  else $error("sift: tap group of no kind");

  tap_marks_in_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      tap_due_known[2] |-> tap_frame_start == tap_due_frame_start[2]
      && tap_run_end == tap_due_run_end[2])
  else $error("sift: a frame start or end of run reached the tap other than three cycles on");

  tap_groups_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      tap_events == counted_events
      && tap_squashed == int'(closed_counts[SIFT_CNT_SQUASHED])
      && tap_dropped == int'(closed_counts[SIFT_CNT_MULTI_DROP])
      && tap_basis_one == counted_basis_one)
  else $error("sift: the tap's groups are not the groups counted");

  // Events: those handed to the packer, less those in pushed words, are the
  // open word's
  logic [TALLY_W-1:0] events_in;
  logic [TALLY_W-1:0] events_out;
  logic [TALLY_W-1:0] events_in_now;
  logic [TALLY_W-1:0] events_out_now;

  always_comb begin
    events_in_now  = '0;
    events_out_now = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      events_in_now += TALLY_W'(grouped.tokens[lane].kind == TOKEN_EVENT);
    end
    for (int port = 0; port < QUEUE_PORTS; port++) begin
      if (push_valid[port] && push_entry[port].word[REC_INPUT_LSB+:INPUT_W] == REC_CODE_SIFT) begin
        events_out_now += TALLY_W'(push_entry[port].word[SIFT_WORD_COUNT_LSB+:SIFT_COUNT_W]) + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events_in  <= '0;
      events_out <= '0;
    end else begin
      events_in  <= events_in + events_in_now;
      events_out <= events_out + events_out_now;
    end
  end

  events_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      events_in - events_out == TALLY_W'(word_events))
  else $error("sift: an event was lost or duplicated in packing");

  // Queue order: every popped word is the oldest one pushed
  record_t shadow[$];
  logic pop_matches;

  always_comb begin
    pop_matches = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (pop_valid[lane]) begin
        pop_matches &= shadow.size() > lane && shadow[lane] == pop_word[lane];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow.delete();
    end else begin
      for (int k = 0; k < int'(popped); k++) begin
        if (shadow.size() > 0) void'(shadow.pop_front());
      end
      for (int port = 0; port < QUEUE_PORTS; port++) begin
        if (push_valid[port]) shadow.push_back(push_entry[port].word);
      end
    end
  end

  queue_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) pop_matches)
  else $error("sift: a word left the queue out of order, twice or never pushed");

  // Counts grow by at most two a cycle and only restart at a take
  logic [1:0] take_pipe;
  logic [SIFT_COUNTERS-1:0][SIFT_COUNTER_W-1:0] previous_count;
  logic out_of_reset;

  abq_chk_reset u_reset (
      .clk         (clk),
      .rst_n       (rst_n),
      .out_of_reset(out_of_reset)
  );

  always_ff @(posedge clk) begin
    take_pipe <= {take_pipe[0], take};
    previous_count <= running_count;
  end

  for (genvar index = 0; index < SIFT_COUNTERS; index++) begin : g_count
    count_grows :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_of_reset && !take_pipe[0] |-> running_count[index] >= previous_count[index]
        && running_count[index] <= previous_count[index] + 2)
    else $error("sift: count %0d jumped outside a take", index);

    count_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
        running_count[index] <= SIFT_COUNTER_W'((64'd1 << COUNT_W) - 1))
    else $error("sift: count %0d passed its width", index);
  end

endmodule

bind abq_sift abq_sift_chk #(
    .COUNT_W(COUNT_W)
) u_abq_sift_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .bypass         (bypass),
    .holding        (holding),
    .busy           (ctl.busy),
    .take           (snapshot.take),
    .group_open     (group_open),
    .word_open      (word_open),
    .word_events    (word_events),
    .grouped        (grouped),
    .push_valid     (push_valid),
    .push_entry     (push_entry),
    .fill           (fill),
    .write_valid    (write_valid),
    .pop_valid      (pop_valid),
    .pop_word       (pop_word),
    .run_gap        (run_gap),
    .in_valid       (in.valid),
    .in_word        (in.word),
    .in_frame_start (in.frame_start),
    .in_run         (in.run),
    .out_valid      (out.valid),
    .out_word       (out.word),
    .out_frame_start(out.frame_start),
    .out_run        (out.run),
    .in_run_end     (run_end),
    .tap_groups     (tap_groups),
    .tap_frame_start(tap.frame_start),
    .tap_run_end    (tap.run_end),
    .closed_counts  (closed_counts),
    .running_count  (running_count)
);
