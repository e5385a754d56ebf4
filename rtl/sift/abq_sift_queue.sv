// Output queue of the sifting unit. Up to four words a cycle are registered
// on the way in and written the cycle after, and up to two leave, lane 0
// first. A frame start leaves alone on both lanes, so a single word ahead of
// it leaves on its own.
module abq_sift_queue #(
    parameter  int unsigned DEPTH   = abq_sift_pkg::QUEUE_DEPTH,
    localparam int unsigned INDEX_W = $clog2(DEPTH),
    localparam int unsigned FILL_W  = INDEX_W + 1
) (
    input logic clk,
    input logic rst_n,
    input logic [abq_sift_pkg::QUEUE_PORTS-1:0] push_valid,
    input abq_sift_pkg::queue_entry_t [abq_sift_pkg::QUEUE_PORTS-1:0] push_entry,
    output logic [abq_pkg::LANES-1:0] pop_valid,
    output abq_pkg::record_t [abq_pkg::LANES-1:0] pop_word,
    output logic pop_frame_start,
    output logic [FILL_W-1:0] fill,
    output logic [abq_sift_pkg::QUEUE_PORTS-1:0] write_valid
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

  // Head: a frame start pair, two words, or one word
  always_comb begin
    pop_frame_start = 1'b0;
    if (fill == '0) begin
      pop_count = 2'd0;
    end else if (first.frame_first) begin
      pop_count = 2'd2;
      pop_frame_start = 1'b1;
    end else if (fill >= FILL_W'(2) && !second.frame_first) begin
      pop_count = 2'd2;
    end else begin
      pop_count = 2'd1;
    end
    pop_valid = {pop_count == 2'd2, pop_count != 2'd0};
    pop_word  = {second.word, first.word};
  end

  // Write register: the packer's ports, cut from the entry decode
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid <= '0;
    end else begin
      write_valid <= push_valid;
    end
    write_entry <= push_entry;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head <= '0;
      fill <= '0;
    end else begin
      head <= head + INDEX_W'(pop_count);
      fill <= fill + FILL_W'(push_count) - FILL_W'(pop_count);
    end
    for (int entry = 0; entry < DEPTH; entry++) begin
      logic [INDEX_W-1:0] offset;
      offset = INDEX_W'(entry) - tail;
      for (int port = 0; port < QUEUE_PORTS; port++) begin
        if (offset == INDEX_W'(port) && write_valid[port]) begin
          entries[entry] <= write_entry[port];
        end
      end
    end
  end

endmodule
