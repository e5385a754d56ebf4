// Servo status: the last measured phase error in fs and the frequency
// offset in ppb, from the loop period F against SLOT_PERIOD. Both are
// read by software only, so every product is spread over as many stages
// as its adds need.
module abq_servo_status #(
    parameter int unsigned ERR_W = 38
) (
    input logic clk,

    input logic signed [            ERR_W-1:0] error_last,
    input logic        [abq_pkg::PERIOD_W-1:0] slot_period,
    input logic        [                 63:0] freq,
    input logic        [ abq_pkg::RECIP_W-1:0] pair_recip,

    output logic signed [31:0] phase_fs,
    output logic signed [31:0] freq_ppb
);
  import abq_pkg::*;

  localparam int unsigned ACC_W = 64;
  localparam int unsigned FS_SCALE = 40690;
  localparam int unsigned FS_SHIFT = 22;
  localparam int unsigned PPB_SCALE = 61035;
  localparam int unsigned PPB_SHIFT = 65;
  localparam int unsigned DIFF_W = 36;
  localparam logic signed [ACC_W:0] DIFF_HIGH = {
    {(ACC_W + 2 - DIFF_W) {1'b0}}, {(DIFF_W - 1) {1'b1}}
  };
  localparam logic signed [ACC_W:0] DIFF_LOW = ~DIFF_HIGH;

  logic signed [ERR_W+16:0] fs_product;
  logic signed [ACC_W:0] freq_diff;
  logic [ACC_W-DIFF_W-15:0] diff_high;
  logic signed [DIFF_W-1:0] freq_diff_sat;
  logic signed [DIFF_W+RECIP_W:0] ppb_partial;
  logic signed [DIFF_W+RECIP_W+17:0] ppb_product;

  // (SLOT_PERIOD << 32) - F, saturated to 36 bits after the shift. The low
  // word of SLOT_PERIOD << 32 is zero, so it only borrows.
  assign diff_high = freq_diff[ACC_W:DIFF_W+15];

  always_ff @(posedge clk) begin
    freq_diff <= {
      {1'b0, slot_period} - {1'b0, freq[ACC_W-1:32]} - (PERIOD_W + 1)'(freq[31:0] != '0),
      -freq[31:0]
    };
    if (diff_high == '0 || diff_high == '1) begin
      freq_diff_sat <= DIFF_W'(freq_diff >>> 16);
    end else begin
      freq_diff_sat <= freq_diff[ACC_W] ? DIFF_W'(DIFF_LOW) : DIFF_W'(DIFF_HIGH);
    end
    phase_fs <= 32'(fs_product >>> FS_SHIFT);
    freq_ppb <= 32'(ppb_product >>> PPB_SHIFT);
  end

  // Products
  abq_servo_mul #(
      .A_W     (ERR_W),
      .B_W     (16),
      .A_PIECES(3),
      .B_PIECES(2),
      .SPREAD  (1'b1)
  ) u_fs_mul (
      .clk    (clk),
      .a      (error_last),
      .b      (16'(FS_SCALE)),
      .product(fs_product)
  );

  abq_servo_mul #(
      .A_W   (DIFF_W),
      .B_W   (RECIP_W),
      .SPREAD(1'b1)
  ) u_ppb_mul (
      .clk    (clk),
      .a      (freq_diff_sat),
      .b      (pair_recip),
      .product(ppb_partial)
  );

  abq_servo_mul #(
      .A_W     (DIFF_W + RECIP_W + 1),
      .B_W     (16),
      .A_PIECES(3),
      .B_PIECES(2),
      .SPREAD  (1'b1)
  ) u_ppb_scale_mul (
      .clk    (clk),
      .a      (ppb_partial),
      .b      (16'(PPB_SCALE)),
      .product(ppb_product)
  );

endmodule
