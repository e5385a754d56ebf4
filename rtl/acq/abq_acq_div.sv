// Restoring shift-subtract divider, one quotient bit per cycle
module abq_acq_div #(
    parameter int unsigned NUM_W = 58,
    parameter int unsigned DEN_W = 32
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             start,
    input  logic [NUM_W-1:0] numerator,
    input  logic [DEN_W-1:0] denominator,
    output logic             busy,
    output logic             done,
    output logic [NUM_W-1:0] quotient
);

  localparam int unsigned COUNT_W = $clog2(NUM_W + 1);

  logic [COUNT_W-1:0] remaining;
  logic [NUM_W-1:0] dividend;
  logic [DEN_W-1:0] divisor;
  logic [DEN_W-1:0] remainder;
  logic [DEN_W:0] shifted;
  logic [DEN_W+1:0] reduced;
  logic take;

  assign shifted = {remainder, dividend[NUM_W-1]};
  assign reduced = {1'b0, shifted} - {2'b00, divisor};
  assign take = !reduced[DEN_W+1];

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
        remaining <= COUNT_W'(NUM_W);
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
      dividend  <= numerator;
      divisor   <= denominator;
      remainder <= '0;
      quotient  <= '0;
    end else if (busy) begin
      dividend  <= {dividend[NUM_W-2:0], 1'b0};
      remainder <= take ? reduced[DEN_W-1:0] : shifted[DEN_W-1:0];
      quotient  <= {quotient[NUM_W-2:0], take};
    end
  end

endmodule
