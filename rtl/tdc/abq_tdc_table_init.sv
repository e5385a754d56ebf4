// Linear table fill after reset
module abq_tdc_table_init #(
    parameter int unsigned DEPTH = abq_pkg::TABLE_DEPTH
) (
    input logic clk,
    input logic rst_n,
    output logic fill_write,
    output logic [abq_pkg::TABLE_ADDR_W-1:0] fill_addr,
    output logic [abq_pkg::TABLE_W-1:0] fill_data,
    output logic tables_ready
);
  import abq_pkg::*;

  // Entry a is ((2a + 1) * 2731) >> 8. 2731 / 128 is 4096 / 192 rounded up,
  // so each entry sits at its bin centre, (a + 0.5) / 192 of a period. We
  // step the product by 2 * 2731 per address instead of multiplying.
  localparam int unsigned FILL_SLOPE = 2731;
  localparam int unsigned FILL_SHIFT = 8;
  localparam int unsigned FILL_ACC_W = FILL_SHIFT + TABLE_W;
  localparam logic [TABLE_ADDR_W-1:0] LAST_ADDR = TABLE_ADDR_W'(DEPTH - 1);

  typedef enum logic {
    FILL_SWEEP,
    FILL_DONE
  } fill_state_e;

  fill_state_e state;
  logic [FILL_ACC_W-1:0] product;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= FILL_SWEEP;
      fill_addr <= '0;
      product <= FILL_ACC_W'(FILL_SLOPE);
    end else if (state == FILL_SWEEP) begin
      fill_addr <= fill_addr + 1'b1;
      product   <= product + FILL_ACC_W'(2 * FILL_SLOPE);
      if (fill_addr == LAST_ADDR) begin
        state <= FILL_DONE;
      end
    end
  end

  assign fill_write = (state == FILL_SWEEP);
  assign fill_data = product[FILL_SHIFT+:TABLE_W];
  assign tables_ready = (state == FILL_DONE);

endmodule
