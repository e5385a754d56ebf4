// Top-level testbench: the block with its delay lines, APB host, AXI memory and oscillator
module tb_abq_top;
  import abq_pkg::*;

  // 384 MHz, in picoseconds
  localparam int HALF_PERIOD = 1302;

  logic clk = 1'b0;
  logic rst_n;
  logic [NUM_INPUTS-1:0][TAPS-1:0] lat_therm;
  logic [NUM_INPUTS-1:0] lat_hit;

  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [APB_DATA_W/8-1:0] pstrb;
  logic [2:0] pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;

  logic [AXI_ID_W-1:0] m_axi_awid;
  logic [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [AXI_LEN_W-1:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [AXI_DATA_W-1:0] m_axi_wdata;
  logic [AXI_STRB_W-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [AXI_ID_W-1:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_bvalid;
  logic m_axi_bready;

  logic signed [DCO_W-1:0] dco_word;
  logic dco_strobe;
  logic irq;
  logic [NUM_DATA_INPUTS-1:0][GATES_PER_CYCLE-1:0] gate_valid;
  logic [NUM_DATA_INPUTS-1:0][GATES_PER_CYCLE-1:0][FINE_W-1:0] gate_code;
  logic [NUM_DATA_INPUTS-1:0][GATE_WIDTH_W-1:0] gate_width;

  longint max_cycles = 0;

  // Clock; the cycle number and the count mirror move just before each rising edge
  always begin
    #(HALF_PERIOD);
    if (abq_tb_pkg::cycle >= 0 || rst_n === 1'b1) abq_tb_pkg::cycle++;
    if (rst_n !== 1'b1) abq_tb_pkg::count_mirror = '0;
    else if (abq_tb_pkg::cycle == abq_tb_pkg::load_edge)
      abq_tb_pkg::count_mirror = abq_tb_pkg::load_value;
    else abq_tb_pkg::count_mirror++;
    clk = 1'b1;
    #(HALF_PERIOD);
    clk = 1'b0;
  end

  abq_top u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .lat_therm(lat_therm),
      .lat_hit(lat_hit),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .dco_word(dco_word),
      .dco_strobe(dco_strobe),
      .irq(irq),
      .gate_valid(gate_valid),
      .gate_code(gate_code),
      .gate_width(gate_width)
  );

  abq_tb_latch u_latch (
      .clk  (clk),
      .therm(lat_therm),
      .hit  (lat_hit)
  );

  abq_tb_apb u_apb (
      .clk(clk),
      .rst_n(rst_n),
      .irq(irq),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr)
  );

  abq_tb_axi_mem u_axi (
      .clk(clk),
      .rst_n(rst_n),
      .awid(m_axi_awid),
      .awaddr(m_axi_awaddr),
      .awlen(m_axi_awlen),
      .awsize(m_axi_awsize),
      .awburst(m_axi_awburst),
      .awcache(m_axi_awcache),
      .awprot(m_axi_awprot),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata(m_axi_wdata),
      .wstrb(m_axi_wstrb),
      .wlast(m_axi_wlast),
      .wvalid(m_axi_wvalid),
      .wready(m_axi_wready),
      .bid(m_axi_bid),
      .bresp(m_axi_bresp),
      .bvalid(m_axi_bvalid),
      .bready(m_axi_bready)
  );

  abq_tb_host u_host (
      .clk(clk),
      .irq(irq)
  );

  abq_tb_decoy u_decoy (
      .clk(clk),
      .irq(irq)
  );

  abq_tb_dco u_dco (
      .clk(clk),
      .rst_n(rst_n),
      .dco_word(dco_word),
      .dco_strobe(dco_strobe)
  );

  abq_tb_script u_script (
      .clk  (clk),
      .irq  (irq),
      .rst_n(rst_n)
  );

  // Interrupt only with an enabled cause; the line is registered, so it lags a cycle
  logic [IRQ_W-1:0] mask_before = '0;
  longint irq_rises = 0;
  logic irq_before = 1'b0;

  always @(negedge clk) begin
    if (rst_n === 1'b1 && $isunknown(irq)) abq_tb_pkg::fail("irq is unknown");
    if (irq === 1'b1 && mask_before == '0 && abq_tb_pkg::cycle - u_apb.irq_write_cycle > 2 &&
        abq_tb_pkg::cycle - u_script.reset_cycle > 2) begin
      abq_tb_pkg::fail("irq is high with every cause masked");
    end
    if (irq === 1'b1 && irq_before !== 1'b1) begin
      irq_rises++;
      abq_tb_pkg::seen($sformatf("irq %0d", abq_tb_pkg::cycle));
    end
    irq_before  = irq;
    mask_before = abq_tb_pkg::irq_mask();
  end

  // Gate ports, data strobes and count jumps, logged for the gate model
  logic [NUM_DATA_INPUTS-1:0][GATE_WIDTH_W-1:0] width_before = '0;
  coarse_t count_before = '0;

  always @(negedge clk) begin
    if (abq_tb_pkg::cycle >= 0 && rst_n !== 1'b1) begin
      abq_tb_pkg::gate_log($sformatf("reset %0d", abq_tb_pkg::cycle));
    end else if (rst_n === 1'b1) begin
      if (abq_tb_pkg::count_mirror != count_before + 1'b1) begin
        abq_tb_pkg::gate_log($sformatf("count %0d %0d", abq_tb_pkg::cycle,
                                       abq_tb_pkg::count_mirror));
      end
      if (lat_hit[NUM_DATA_INPUTS-1:0] != '0) begin
        abq_tb_pkg::gate_log($sformatf("hit %0d %0h", abq_tb_pkg::cycle,
                                       lat_hit[NUM_DATA_INPUTS-1:0]));
      end
      for (int i = 0; i < NUM_DATA_INPUTS; i++) begin
        if (gate_valid[i] !== '0) begin
          abq_tb_pkg::gate_log($sformatf(
                               "gate %0d %0d %0d %b %0d %0d %0d",
                               abq_tb_pkg::cycle,
                               abq_tb_pkg::count_mirror,
                               i,
                               gate_valid[i],
                               gate_code[i][0],
                               gate_code[i][1],
                               gate_width[i]
                               ));
        end
      end
    end
    for (int i = 0; i < NUM_DATA_INPUTS; i++) begin
      if (abq_tb_pkg::cycle >= 0 && gate_width[i] !== width_before[i]) begin
        abq_tb_pkg::gate_log($sformatf("width %0d %0d %0d", abq_tb_pkg::cycle, i, gate_width[i]));
      end
    end
    width_before = gate_width;
    count_before = abq_tb_pkg::count_mirror;
  end

  // Cycle watchdog
  always @(posedge clk) begin
    if (max_cycles == 0 && abq_tb_pkg::cycle == 0) begin
      if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = u_script.cycle_bound;
    end
    if (max_cycles > 0 && abq_tb_pkg::cycle > max_cycles) begin
      $fatal(1, "watchdog: cycle %0d passed the bound of %0d", abq_tb_pkg::cycle, max_cycles);
    end
  end

  task automatic finish();
    $display("hits %0d, words read %0d, detections %0d, frame starts %0d, drop markers %0d",
             u_latch.hits_driven, u_host.words_read, u_host.detections, u_host.frame_starts,
             u_host.drop_markers);
    $display("bursts %0d, beats %0d, interrupts %0d, DCO strobes %0d", u_axi.burst_count,
             u_axi.beat_count, irq_rises, u_dco.strobes);
    $display("APB transfers %0d, at most %0d wait states outside TBL_DATA", u_apb.transfers,
             u_apb.most_waits);
    u_dco.summary();
    if (abq_tb_pkg::seen_fd != 0) $fclose(abq_tb_pkg::seen_fd);
    abq_tb_pkg::seen_fd = 0;
    if (abq_tb_pkg::gate_fd != 0) $fclose(abq_tb_pkg::gate_fd);
    abq_tb_pkg::gate_fd = 0;
    if (abq_tb_pkg::errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", abq_tb_pkg::errors);
    $finish;
  endtask

endmodule
