// Shift-add multiplier, one multiplier bit per cycle
module abq_acq_mul #(
    parameter int unsigned A_W = 40,
    parameter int unsigned B_W = 32
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               start,
    input  logic [    A_W-1:0] multiplicand,
    input  logic [    B_W-1:0] multiplier,
    output logic               busy,
    output logic               done,
    output logic [A_W+B_W-1:0] product
);

  localparam int unsigned COUNT_W = $clog2(B_W + 1);

  logic [COUNT_W-1:0] remaining;
  logic [A_W+B_W-1:0] addend;
  logic [B_W-1:0] bits;

  // Control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      done <= 1'b0;
      remaining <= '0;
    end else begin
      done <= 1'b0;
      if (start) begin
        busy <= 1'b1;
        remaining <= COUNT_W'(B_W);
      end else if (busy) begin
        remaining <= remaining - 1'b1;
        if (remaining == COUNT_W'(1)) begin
          busy <= 1'b0;
          done <= 1'b1;
        end
      end
    end
  end

  // Datapath
  always_ff @(posedge clk) begin
    if (start) begin
      addend <= (A_W + B_W)'(multiplicand);
      bits <= multiplier;
      product <= '0;
    end else if (busy) begin
      addend <= addend << 1;
      bits   <= bits >> 1;
      if (bits[0]) begin
        product <= product + addend;
      end
    end
  end

endmodule
