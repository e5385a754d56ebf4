// Multiplier of a signed by an unsigned operand. The first stage registers
// six piece products, the second adds them in carry-save form. With SPREAD
// clear the second stage finishes with a carry-select add in 24-bit
// chunks, and the product leaves after two cycles. With SPREAD set the
// carry-save pair is registered and one chunk is added per cycle with its
// carry registered, so the product leaves after 2 + CHUNKS cycles and no
// stage holds more than one chunk's carry chain.
module abq_servo_mul #(
    parameter int unsigned A_W      = 38,
    parameter int unsigned B_W      = 32,
    parameter int unsigned A_PIECES = 2,
    parameter int unsigned B_PIECES = 3,
    parameter bit          SPREAD   = 1'b0
) (
    input logic clk,

    input  logic signed [      A_W-1:0] a,
    input  logic        [      B_W-1:0] b,
    output logic signed [A_W+B_W:0] product
);

  localparam int unsigned P_W = A_W + B_W + 1;
  localparam int unsigned A_PIECE_W = (A_W + A_PIECES - 1) / A_PIECES;
  localparam int unsigned B_PIECE_W = (B_W + B_PIECES - 1) / B_PIECES;
  localparam int unsigned PIECE_W = A_PIECE_W + B_PIECE_W + 1;
  localparam int unsigned PIECES = 6;
  localparam int unsigned CHUNK_W = 24;
  localparam int unsigned CHUNKS = (P_W + CHUNK_W - 1) / CHUNK_W;
  localparam int unsigned SUM_W = CHUNKS * CHUNK_W;
  localparam int unsigned CARRY_CHUNKS = CHUNKS * (CHUNKS + 1) / 2;

  // Place of chunk j of row k (j >= k) among the spread build's carries
  function automatic int unsigned carry_slot(input int unsigned row, input int unsigned chunk);
    return row * (2 * CHUNKS + 1 - row) / 2 + chunk - row;
  endfunction

  logic signed [A_PIECES*A_PIECE_W-1:0] a_wide;
  logic [B_PIECES*B_PIECE_W-1:0] b_wide;
  logic signed [PIECE_W-1:0] piece[PIECES];

  assign a_wide = (A_PIECES * A_PIECE_W)'(a);
  assign b_wide = (B_PIECES * B_PIECE_W)'(b);

  // Piece products; only the top piece of a carries the sign
  always_ff @(posedge clk) begin
    for (int i = 0; i < A_PIECES; i++) begin
      for (int j = 0; j < B_PIECES; j++) begin
        if (i == A_PIECES - 1) begin
          piece[i*B_PIECES+j] <= PIECE_W'($signed(a_wide[i*A_PIECE_W+:A_PIECE_W]))
              * PIECE_W'($signed({1'b0, b_wide[j*B_PIECE_W+:B_PIECE_W]}));
        end else begin
          piece[i*B_PIECES+j] <= PIECE_W'($signed({1'b0, a_wide[i*A_PIECE_W+:A_PIECE_W]}))
              * PIECE_W'($signed({1'b0, b_wide[j*B_PIECE_W+:B_PIECE_W]}));
        end
      end
    end
  end

  // Terms at their weights, sign extended
  logic [SUM_W-1:0] term[PIECES];

  always_comb begin
    for (int i = 0; i < A_PIECES; i++) begin
      for (int j = 0; j < B_PIECES; j++) begin
        term[i*B_PIECES+j] = SUM_W'(piece[i*B_PIECES+j]) << (i * A_PIECE_W + j * B_PIECE_W);
      end
    end
  end

  // Three levels of 3:2 compressors
  logic [SUM_W-1:0] save_sum;
  logic [SUM_W-1:0] save_carry;

  always_comb begin
    logic [SUM_W-1:0] sum_a;
    logic [SUM_W-1:0] carry_a;
    logic [SUM_W-1:0] sum_b;
    logic [SUM_W-1:0] carry_b;
    logic [SUM_W-1:0] sum_c;
    logic [SUM_W-1:0] carry_c;

    sum_a = term[0] ^ term[1] ^ term[2];
    carry_a = (term[0] & term[1] | term[0] & term[2] | term[1] & term[2]) << 1;
    sum_b = term[3] ^ term[4] ^ term[5];
    carry_b = (term[3] & term[4] | term[3] & term[5] | term[4] & term[5]) << 1;
    sum_c = sum_a ^ carry_a ^ sum_b;
    carry_c = (sum_a & carry_a | sum_a & sum_b | carry_a & sum_b) << 1;
    save_sum = sum_c ^ carry_c ^ carry_b;
    save_carry = (sum_c & carry_c | sum_c & carry_b | carry_c & carry_b) << 1;
  end

  if (!SPREAD) begin : g_select
    // Carry-select add in the same stage
    always_ff @(posedge clk) begin
      // The last chunk may run past the product
      /* verilator lint_off UNUSEDSIGNAL */
      logic [SUM_W-1:0] total;
      /* verilator lint_on UNUSEDSIGNAL */
      logic [CHUNK_W:0] plain;
      logic [CHUNK_W:0] plus_one;
      logic carry;

      carry = 1'b0;
      for (int k = 0; k < CHUNKS; k++) begin
        plain = {1'b0, save_sum[k*CHUNK_W+:CHUNK_W]} + {1'b0, save_carry[k*CHUNK_W+:CHUNK_W]};
        plus_one = {1'b0, save_sum[k*CHUNK_W+:CHUNK_W]} + {1'b0, save_carry[k*CHUNK_W+:CHUNK_W]}
            + 1'b1;
        total[k*CHUNK_W+:CHUNK_W] = carry ? plus_one[CHUNK_W-1:0] : plain[CHUNK_W-1:0];
        carry = carry ? plus_one[CHUNK_W] : plain[CHUNK_W];
      end
      product <= P_W'(total);
    end
  end else begin : g_spread
    // Row k holds the sum with chunks below k added, and only the carries of
    // chunk k and up, since an added chunk leaves no carry; chunk k is added
    // between rows k and k + 1
    // The last row's top may run past the product
    /* verilator lint_off UNUSEDSIGNAL */
    logic [SUM_W-1:0] row_sum[CHUNKS+1];
    /* verilator lint_on UNUSEDSIGNAL */
    logic [CHUNK_W-1:0] row_carry[CARRY_CHUNKS];
    logic [CHUNKS-1:1] row_in;

    always_ff @(posedge clk) begin
      row_sum[0] <= save_sum;
      for (int j = 0; j < CHUNKS; j++) begin
        row_carry[carry_slot(0, j)] <= save_carry[j*CHUNK_W+:CHUNK_W];
      end
      for (int k = 0; k < CHUNKS; k++) begin
        logic [CHUNK_W:0] chunk;
        if (k == 0) begin
          chunk = {1'b0, row_sum[0][0+:CHUNK_W]} + {1'b0, row_carry[carry_slot(0, 0)]};
        end else begin
          chunk = {1'b0, row_sum[k][k*CHUNK_W+:CHUNK_W]} + {1'b0, row_carry[carry_slot(k, k)]}
              + (CHUNK_W + 1)'(row_in[k]);
        end
        row_sum[k+1] <= row_sum[k];
        row_sum[k+1][k*CHUNK_W+:CHUNK_W] <= chunk[CHUNK_W-1:0];
        for (int j = k + 1; j < CHUNKS; j++) begin
          row_carry[carry_slot(k+1, j)] <= row_carry[carry_slot(k, j)];
        end
        if (k + 1 < CHUNKS) begin
          row_in[k+1] <= chunk[CHUNK_W];
        end
      end
    end

    assign product = P_W'(row_sum[CHUNKS]);
  end

endmodule
