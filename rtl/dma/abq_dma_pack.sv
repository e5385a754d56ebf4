// Beat assembly: up to two beats a cycle into the even and odd buffer banks
module abq_dma_pack
  import abq_dma_pkg::*;
#(
    parameter int unsigned BUFFER_BEATS = 512,
    localparam int unsigned SLOT_INDEX_W = $clog2(BUFFER_BEATS),
    localparam int unsigned ROW_W = SLOT_INDEX_W - 1
) (
    input logic clk,

    input abq_pkg::record_t [2:0] word,
    input logic [1:0] beat_valid,
    input logic [1:0][SLOT_INDEX_W-1:0] beat_slot,
    input half_sel_e [1:0] beat_low,
    input half_sel_e [1:0] beat_high,
    input half_sel_e hold_load,

    output logic [1:0] bank_write,
    output logic [1:0][ROW_W-1:0] bank_row,
    output logic [1:0][abq_pkg::AXI_DATA_W-1:0] bank_data
);

  abq_pkg::record_t hold;

  function automatic abq_pkg::record_t pick(
      input half_sel_e select, input abq_pkg::record_t [2:0] words, input abq_pkg::record_t held);
    case (select)
      HALF_HOLD: return held;
      HALF_WORD0: return words[0];
      HALF_WORD1: return words[1];
      HALF_WORD2: return words[2];
      default: return '0;
    endcase
  endfunction

  always_ff @(posedge clk) begin
    if (hold_load != HALF_NONE) hold <= pick(hold_load, word, hold);
  end

  // The two beats of one cycle are in consecutive slots, so in different banks
  always_comb begin
    bank_write = '0;
    bank_row   = '0;
    bank_data  = '0;
    for (int beat = 0; beat < 2; beat++) begin
      if (beat_valid[beat]) begin
        bank_write[beat_slot[beat][0]] = 1'b1;
        bank_row[beat_slot[beat][0]] = beat_slot[beat][SLOT_INDEX_W-1:1];
        bank_data[beat_slot[beat][0]] = {
          pick(beat_high[beat], word, hold), pick(beat_low[beat], word, hold)
        };
      end
    end
  end

endmodule
