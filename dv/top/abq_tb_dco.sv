// Oscillator plant that integrates the steering word at each strobe
module abq_tb_dco
  import abq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic signed [DCO_W-1:0] dco_word,
    input logic dco_strobe
);
  longint integral = 0;
  longint strobes = 0;
  logic signed [DCO_W-1:0] last_word = '0;

  // Log the word when it changes, and the phase it has built up
  always @(negedge clk) begin
    if (rst_n === 1'b1) begin
      if ($isunknown(dco_strobe)) abq_tb_pkg::fail("dco_strobe is unknown");
      if (dco_strobe === 1'b1) begin
        if ($isunknown(dco_word)) begin
          abq_tb_pkg::fail("dco_word is unknown at a strobe");
        end else begin
          integral += longint'(dco_word);
          strobes++;
          if (strobes == 1 || dco_word != last_word) begin
            abq_tb_pkg::seen($sformatf(
                             "event dco %0d %0d %0d", abq_tb_pkg::cycle, dco_word, integral));
          end
          last_word = dco_word;
        end
      end
    end
  end

  function automatic void summary();
    abq_tb_pkg::seen($sformatf("event dco_total %0d %0d", strobes, integral));
  endfunction

endmodule
