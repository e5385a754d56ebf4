// Entries of closed frames between the record side and the judge, which
// takes each one when the sifting tap brings the frame start or run end
// that closed it
module abq_decoy_queue #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 8
) (
    input logic clk,
    input logic rst_n,

    input logic             push,
    input logic [WIDTH-1:0] push_data,

    input  logic             pop,
    output logic             head_valid,
    output logic [WIDTH-1:0] head,

    output logic [$clog2(DEPTH):0] fill
);

  localparam int unsigned POINTER_W = $clog2(DEPTH);

  logic [WIDTH-1:0] storage[DEPTH];
  logic [POINTER_W-1:0] read_pointer;
  logic [POINTER_W-1:0] write_pointer;
  logic take;
  logic put;

  function automatic logic [POINTER_W-1:0] step(input logic [POINTER_W-1:0] pointer);
    return pointer == POINTER_W'(DEPTH - 1) ? '0 : pointer + 1'b1;
  endfunction

  assign head_valid = fill != '0;
  assign head = storage[read_pointer];
  assign take = pop && head_valid;
  assign put = push && (fill != ($clog2(DEPTH) + 1)'(DEPTH) || take);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pointer <= '0;
      write_pointer <= '0;
      fill <= '0;
    end else begin
      if (take) begin
        read_pointer <= step(read_pointer);
      end
      if (put) begin
        write_pointer <= step(write_pointer);
      end
      fill <= fill + ($clog2(DEPTH) + 1)'(put) - ($clog2(DEPTH) + 1)'(take);
    end
  end

  always_ff @(posedge clk) begin
    if (put) begin
      storage[write_pointer] <= push_data;
    end
  end

endmodule
