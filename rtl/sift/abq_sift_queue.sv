// Output queue of the sifting unit. Up to four words a cycle are registered
// on the way in and written the cycle after, and up to two leave, lane 0
// first. A frame start leaves alone on both lanes, so a single word ahead of
// it leaves on its own. The end of a run marks the last word written before
// it, and no word leaves in the cycle after that word, so the run state at
// the output can fall between two runs.
module abq_sift_queue #(
    parameter  int unsigned DEPTH   = abq_sift_pkg::QUEUE_DEPTH,
    localparam int unsigned INDEX_W = $clog2(DEPTH),
    localparam int unsigned FILL_W  = INDEX_W + 1
) (
    input logic clk,
    input logic rst_n,
    input logic [abq_sift_pkg::QUEUE_PORTS-1:0] push_valid,
    input abq_sift_pkg::queue_entry_t [abq_sift_pkg::QUEUE_PORTS-1:0] push_entry,
    input logic push_run_end,
    output logic [abq_pkg::LANES-1:0] pop_valid,
    output abq_pkg::record_t [abq_pkg::LANES-1:0] pop_word,
    output logic [abq_pkg::LANES-1:0][abq_pkg::DECOY_CLASS_W-1:0] pop_slot_class,
    output logic pop_frame_start,
    output logic [FILL_W-1:0] fill,
    output logic [abq_sift_pkg::QUEUE_PORTS-1:0] write_valid,
    output logic write_run_end,
    output logic run_gap,
    output logic run_idle_end,
    output logic run_owed
);
  import abq_pkg::*;
  import abq_sift_pkg::*;

  localparam int unsigned PUSH_W = $clog2(QUEUE_PORTS + 1);

  queue_entry_t [DEPTH-1:0] entries;
  queue_entry_t [QUEUE_PORTS-1:0] write_entry;
  logic [INDEX_W-1:0] head;
  logic [INDEX_W-1:0] tail;
  logic [PUSH_W-1:0] push_count;
  logic [1:0] pop_count;
  logic [QUEUE_PORTS-1:0] write_last;
  logic mark_newest;
  logic end_with_pop;
  logic last_popped;
  logic end_in_gap;
  logic owed_end;
  queue_entry_t first;
  queue_entry_t second;

  assign tail   = head + INDEX_W'(fill);
  assign first  = entries[head];
  assign second = entries[head+INDEX_W'(1)];

  always_comb begin
    push_count = '0;
    for (int port = 0; port < QUEUE_PORTS; port++) begin
      push_count += PUSH_W'(write_valid[port]);
    end
  end

  // Head: a frame start pair, two words, or one word. Nothing leaves in the
  // gap after the last word of a run, and that word leaves last in its cycle.
  always_comb begin
    pop_frame_start = 1'b0;
    if (fill == '0 || run_gap) begin
      pop_count = 2'd0;
    end else if (first.frame_first) begin
      pop_count = 2'd2;
      pop_frame_start = 1'b1;
    end else if (fill >= FILL_W'(2) && !second.frame_first && !first.run_last) begin
      pop_count = 2'd2;
    end else begin
      pop_count = 2'd1;
    end
    pop_valid = {pop_count == 2'd2, pop_count != 2'd0};
    pop_word  = {second.word, first.word};
    pop_slot_class = {second.slot_class, first.slot_class};
  end

  // End of a run: on the last word it writes, else on the newest word left,
  // else at once
  always_comb begin
    for (int port = 0; port < QUEUE_PORTS; port++) begin
      write_last[port] = write_run_end && write_valid[port]
          && (port == QUEUE_PORTS - 1 || !write_valid[(port+1)%QUEUE_PORTS]);
    end
  end

  assign mark_newest = write_run_end && push_count == '0 && fill > FILL_W'(pop_count);
  assign end_with_pop = write_run_end && push_count == '0 && fill == FILL_W'(pop_count);
  assign last_popped = pop_count != 2'd0 && ((pop_count == 2'd2 ? second.run_last : first.run_last)
      || end_with_pop);

  // An end that meets the gap of the one before belongs to a run that left
  // no word, so the output shows that run for one cycle once the gap is over
  assign end_in_gap = end_with_pop && pop_count == 2'd0 && run_gap;
  assign run_idle_end = end_with_pop && pop_count == 2'd0 && !run_gap || owed_end;

  // Write register: the packer's ports, cut from the entry decode
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid <= '0;
      write_run_end <= 1'b0;
    end else begin
      write_valid <= push_valid;
      write_run_end <= push_run_end;
    end
    write_entry <= push_entry;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head <= '0;
      fill <= '0;
      run_gap <= 1'b0;
      run_owed <= 1'b0;
      owed_end <= 1'b0;
    end else begin
      head <= head + INDEX_W'(pop_count);
      fill <= fill + FILL_W'(push_count) - FILL_W'(pop_count);
      run_gap <= last_popped;
      run_owed <= end_in_gap;
      owed_end <= run_owed;
    end
    for (int entry = 0; entry < DEPTH; entry++) begin
      logic [INDEX_W-1:0] offset;
      offset = INDEX_W'(entry) - tail;
      for (int port = 0; port < QUEUE_PORTS; port++) begin
        if (offset == INDEX_W'(port) && write_valid[port]) begin
          entries[entry].frame_first <= write_entry[port].frame_first;
          entries[entry].run_last <= write_last[port];
          entries[entry].slot_class <= write_entry[port].slot_class;
          entries[entry].word <= write_entry[port].word;
        end
      end
      if (mark_newest && offset == '1) begin
        entries[entry].run_last <= 1'b1;
      end
    end
  end

endmodule
