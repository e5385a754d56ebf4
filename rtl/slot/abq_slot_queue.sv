// Skid queue of mapped stream cycles in front of the frame stage; the head
// is read straight from the registers
module abq_slot_queue #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 8
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       push,
    input  logic [          WIDTH-1:0] push_data,
    input  logic                       pop,
    output logic [          WIDTH-1:0] head,
    output logic [$clog2(DEPTH+1)-1:0] count,
    output logic                       overflow
);
  localparam int unsigned INDEX_W = $clog2(DEPTH);

  logic [DEPTH-1:0][WIDTH-1:0] slots;
  logic [INDEX_W-1:0] read_index;
  logic [INDEX_W-1:0] write_index;
  logic full;
  logic empty;
  logic write;
  logic read;

  assign full = count == DEPTH[$bits(count)-1:0];
  assign empty = count == '0;
  assign write = push && (!full || pop);
  assign read = pop && !empty;
  assign overflow = push && full && !pop;
  assign head = slots[read_index];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_index <= '0;
      write_index <= '0;
      count <= '0;
    end else begin
      if (write) begin
        write_index <= write_index == INDEX_W'(DEPTH - 1) ? '0 : write_index + 1'b1;
      end
      if (read) begin
        read_index <= read_index == INDEX_W'(DEPTH - 1) ? '0 : read_index + 1'b1;
      end
      count <= count + $bits(count)'(write) - $bits(count)'(read);
    end
  end

  always_ff @(posedge clk) begin
    if (write) begin
      slots[write_index] <= push_data;
    end
  end

endmodule
