// Unit testbench of the servo multiplier: random and extreme operands
// against the product computed here, in both the two-stage and the spread
// build, each checked after its own latency.
module tb_abq_servo_mul;

  localparam int unsigned WATCHDOG_CYCLES = 200_000;
  localparam int unsigned SELECT_LATENCY = 2;
  localparam int unsigned SPREAD_LATENCY = 2 + 3;
  localparam int unsigned SCALE_LATENCY = 2 + 4;

  logic clk = 1'b0;

  always #1302ps clk = !clk;

  // Loop gain shape, two-stage and spread; status scale shape, spread
  logic signed [37:0] gain_a;
  logic [31:0] gain_b;
  logic signed [70:0] gain_select;
  logic signed [70:0] gain_spread;
  logic signed [68:0] scale_a;
  logic [15:0] scale_b;
  logic signed [85:0] scale_product;

  abq_servo_mul #(
      .A_W(38),
      .B_W(32)
  ) u_select (
      .clk    (clk),
      .a      (gain_a),
      .b      (gain_b),
      .product(gain_select)
  );

  abq_servo_mul #(
      .A_W   (38),
      .B_W   (32),
      .SPREAD(1'b1)
  ) u_spread (
      .clk    (clk),
      .a      (gain_a),
      .b      (gain_b),
      .product(gain_spread)
  );

  abq_servo_mul #(
      .A_W     (69),
      .B_W     (16),
      .A_PIECES(3),
      .B_PIECES(2),
      .SPREAD  (1'b1)
  ) u_scale (
      .clk    (clk),
      .a      (scale_a),
      .b      (scale_b),
      .product(scale_product)
  );

  int unsigned cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: test ran past %0d cycles", WATCHDOG_CYCLES);
    end
  end

  // Operands: random, or the extremes of either sign
  function automatic logic [95:0] draw(input int unsigned round, input int unsigned width);
    logic [95:0] value;
    value = {$urandom, $urandom, $urandom};
    case (round % 8)
      0: value = '0;
      1: value = '1;
      2: value = 96'(1) << (width - 1);
      3: value = ~(96'(1) << (width - 1));
      default: ;
    endcase
    return value;
  endfunction

  initial begin
    int unsigned rounds;
    int unsigned errors;
    logic signed [70:0] gain_expected[$];
    logic signed [85:0] scale_expected[$];

    if (!$value$plusargs("rounds=%d", rounds)) rounds = 20000;
    errors = 0;
    for (int unsigned round = 0; round < rounds + SCALE_LATENCY; round++) begin
      // Check and drive on the falling edge, clear of the rising edge in any
      // time precision; operands driven here are taken at the next rising
      // edge, so a product of latency L is seen L falling edges later
      @(negedge clk);
      if (round >= SELECT_LATENCY && gain_select != gain_expected[round-SELECT_LATENCY]) begin
        if (errors < 5) $error("round %0d: two-stage product %h", round, gain_select);
        errors++;
      end
      if (round >= SPREAD_LATENCY && gain_spread != gain_expected[round-SPREAD_LATENCY]) begin
        if (errors < 5) $error("round %0d: spread product %h", round, gain_spread);
        errors++;
      end
      if (round >= SCALE_LATENCY && scale_product != scale_expected[round-SCALE_LATENCY]) begin
        if (errors < 5) $error("round %0d: scale product %h", round, scale_product);
        errors++;
      end
      gain_a  = 38'(draw(round, 38));
      gain_b  = 32'(draw(round / 8, 32));
      scale_a = 69'(draw(round, 69));
      scale_b = 16'(draw(round / 8, 16));
      gain_expected.push_back(71'(gain_a) * $signed({39'd0, gain_b}));
      scale_expected.push_back(86'(scale_a) * $signed({70'd0, scale_b}));
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
