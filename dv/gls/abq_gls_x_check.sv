// Control outputs of the synthesized block must be known once reset ends
module abq_gls_x_check (
    input logic clk,
    input logic rst_n,
    input logic irq,
    input logic pready,
    input logic pslverr,
    input logic m_axi_awvalid,
    input logic m_axi_wvalid,
    input logic m_axi_bready,
    input logic dco_strobe,
    input logic [abq_pkg::NUM_DATA_INPUTS-1:0][abq_pkg::GATES_PER_CYCLE-1:0] gate_valid
);

  int unsigned cycles_checked = 0;

  // Values read here are those of the cycle before the edge, so the first
  // edge with rst_n high sees the state that reset left.
  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      if (cycles_checked == 0) $display("gls: checking control outputs for X from %0t", $time);
      cycles_checked <= cycles_checked + 1;
      if ($isunknown(
              {
                irq,
                pready,
                pslverr,
                m_axi_awvalid,
                m_axi_wvalid,
                m_axi_bready,
                dco_strobe,
                gate_valid
              }
          )) begin
        $error(
            "gls: unknown control output after reset: irq=%b pready=%b pslverr=%b awvalid=%b wvalid=%b bready=%b dco_strobe=%b gate_valid=%b",
            irq, pready, pslverr, m_axi_awvalid, m_axi_wvalid, m_axi_bready, dco_strobe,
            gate_valid);
      end
    end
  end

  final begin
    if (cycles_checked == 0) $error("gls: reset never ended, no output was checked");
  end

endmodule

bind abq_top abq_gls_x_check u_gls_x_check (
    .clk          (clk),
    .rst_n        (rst_n),
    .irq          (irq),
    .pready       (pready),
    .pslverr      (pslverr),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_bready (m_axi_bready),
    .dco_strobe   (dco_strobe),
    .gate_valid   (gate_valid)
);
