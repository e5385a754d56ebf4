// Photon-timing and synchronization receiver, top level
//
// Nine front ends time-stamp the delay-line snapshots against one coarse
// count, the calibration turns codes into fine times, the merge sorts the
// nine streams onto two lanes, and the slot map turns each detection into a
// record. On their way to the DMA, the records of sifted frames become
// sifted words. The servo publishes the epochs the slot map needs from the
// pilot, after the acquisition has found it, frame sync finds the frame
// offset from the records, the gate generator places the detector gates on
// the epochs, and the register file drives every unit.
module abq_top (
    input logic clk,
    input logic rst_n,

    // Delay-line latches
    input logic [abq_pkg::NUM_INPUTS-1:0][abq_pkg::TAPS-1:0] lat_therm,
    input logic [abq_pkg::NUM_INPUTS-1:0]                    lat_hit,

    // APB4 completer
    input  logic                           psel,
    input  logic                           penable,
    input  logic                           pwrite,
    input  logic [abq_pkg::APB_ADDR_W-1:0] paddr,
    input  logic [abq_pkg::APB_DATA_W-1:0] pwdata,
    input  logic [                    3:0] pstrb,
    input  logic [                    2:0] pprot,
    output logic [abq_pkg::APB_DATA_W-1:0] prdata,
    output logic                           pready,
    output logic                           pslverr,

    // AXI4 write manager
    output logic [  abq_pkg::AXI_ID_W-1:0] m_axi_awid,
    output logic [abq_pkg::AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [ abq_pkg::AXI_LEN_W-1:0] m_axi_awlen,
    output logic [                    2:0] m_axi_awsize,
    output logic [                    1:0] m_axi_awburst,
    output logic [                    3:0] m_axi_awcache,
    output logic [                    2:0] m_axi_awprot,
    output logic                           m_axi_awvalid,
    input  logic                           m_axi_awready,
    output logic [abq_pkg::AXI_DATA_W-1:0] m_axi_wdata,
    output logic [abq_pkg::AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                           m_axi_wlast,
    output logic                           m_axi_wvalid,
    input  logic                           m_axi_wready,
    input  logic [  abq_pkg::AXI_ID_W-1:0] m_axi_bid,
    input  logic [                    1:0] m_axi_bresp,
    input  logic                           m_axi_bvalid,
    output logic                           m_axi_bready,

    // DCO steering
    output logic signed [abq_pkg::DCO_W-1:0] dco_word,
    output logic                             dco_strobe,

    output logic irq,

    // Gates
    output logic [abq_pkg::NUM_DATA_INPUTS-1:0][abq_pkg::GATES_PER_CYCLE-1:0] gate_valid,
    output logic [abq_pkg::NUM_DATA_INPUTS-1:0][abq_pkg::GATES_PER_CYCLE-1:0][abq_pkg::FINE_W-1:0] gate_code,
    output logic [abq_pkg::NUM_DATA_INPUTS-1:0][abq_pkg::GATE_WIDTH_W-1:0] gate_width
);
  import abq_pkg::*;

  localparam int unsigned MERGE_DEPTH = 16;

  coarse_t count;

  abq_tdc_ctl_if tdc_ctl ();
  abq_raw_event_if raw[NUM_INPUTS] ();
  abq_timed_event_if timed_bus ();
  abq_lane_if lanes ();
  abq_epoch_if epoch ();
  abq_record_if rec ();
  abq_record_if rec_classed ();
  abq_record_if rec_dma ();
  abq_bg_sample_if bg ();
  abq_residual_if resid ();
  abq_offset_if offset_bus ();
  abq_apb_if apb ();
  abq_axi_wr_if axi ();
  abq_merge_ctl_if merge_ctl ();
  abq_servo_ctl_if servo_ctl ();
  abq_slot_ctl_if slot_ctl ();
  abq_dma_ctl_if dma_ctl ();
  abq_fsync_ctl_if fsync_ctl ();
  abq_stats_ctl_if stats_ctl ();
  abq_acq_handoff_if acq_handoff ();
  abq_gate_ctl_if gate_ctl ();
  abq_sift_ctl_if sift_ctl ();
  abq_fsync_verdict_if verdict ();
  abq_decoy_tap_if decoy_tap ();
  abq_decoy_ctl_if decoy_ctl ();

  // APB
  assign apb.psel = psel;
  assign apb.penable = penable;
  assign apb.pwrite = pwrite;
  assign apb.paddr = paddr;
  assign apb.pwdata = pwdata;
  assign apb.pstrb = pstrb;
  assign apb.pprot = pprot;
  assign prdata = apb.prdata;
  assign pready = apb.pready;
  assign pslverr = apb.pslverr;

  // AXI
  assign m_axi_awid = axi.awid;
  assign m_axi_awaddr = axi.awaddr;
  assign m_axi_awlen = axi.awlen;
  assign m_axi_awsize = axi.awsize;
  assign m_axi_awburst = axi.awburst;
  assign m_axi_awcache = axi.awcache;
  assign m_axi_awprot = axi.awprot;
  assign m_axi_awvalid = axi.awvalid;
  assign axi.awready = m_axi_awready;
  assign m_axi_wdata = axi.wdata;
  assign m_axi_wstrb = axi.wstrb;
  assign m_axi_wlast = axi.wlast;
  assign m_axi_wvalid = axi.wvalid;
  assign axi.wready = m_axi_wready;
  assign axi.bid = m_axi_bid;
  assign axi.bresp = m_axi_bresp;
  assign axi.bvalid = m_axi_bvalid;
  assign m_axi_bready = axi.bready;

  // Frame sync
  abq_frame_sync u_frame_sync (
      .clk(clk),
      .rst_n(rst_n),
      .rec(rec),
      .offset(offset_bus),
      .ctl(fsync_ctl),
      .verdict(verdict),
      .len_pilots_m1(slot_ctl.len_pilots_m1),
      .marker_len(slot_ctl.marker_len)
  );

  // Pilot acquisition
  abq_pilot_acq u_pilot_acq (
      .clk(clk),
      .rst_n(rst_n),
      .lanes(lanes),
      .ctl(servo_ctl),
      .handoff(acq_handoff),
      .slot_period(servo_ctl.period)
  );

  // Time base and front ends
  abq_timebase u_timebase (
      .clk  (clk),
      .rst_n(rst_n),
      .ctl  (tdc_ctl),
      .count(count)
  );

  for (genvar i = 0; i < NUM_INPUTS; i++) begin : g_fe
    abq_tdc_fe u_fe (
        .clk   (clk),
        .rst_n (rst_n),
        .therm (lat_therm[i]),
        .hit   (lat_hit[i]),
        .count (count),
        .enable(tdc_ctl.ch_en[i]),
        .raw   (raw[i])
    );
  end

  // Calibration and lookup
  abq_tdc_cal u_tdc_cal (
      .clk  (clk),
      .rst_n(rst_n),
      .raw  (raw),
      .count(count),
      .ctl  (tdc_ctl),
      .bg   (bg),
      .timed(timed_bus)
  );

  // Merge onto two lanes
  abq_merge #(
      .DEPTH (MERGE_DEPTH),
      .INPUTS(NUM_INPUTS)
  ) u_merge (
      .clk  (clk),
      .rst_n(rst_n),
      .timed(timed_bus),
      .lanes(lanes),
      .ctl  (merge_ctl)
  );

  // Epochs
  abq_servo u_servo (
      .clk       (clk),
      .rst_n     (rst_n),
      .lanes     (lanes),
      .ctl       (servo_ctl),
      .epoch     (epoch),
      .handoff   (acq_handoff),
      .resid     (resid),
      .dco_word  (dco_word),
      .dco_strobe(dco_strobe)
  );

  // Records
  abq_slot_map u_slot_map (
      .clk   (clk),
      .rst_n (rst_n),
      .lanes (lanes),
      .epoch (epoch),
      .ctl   (slot_ctl),
      .offset(offset_bus),
      .rec   (rec),
      .bg    (bg),
      .resid (resid)
  );

  // Decoy classes and counts, then sifting; statistics and frame sync read
  // the records before both
  abq_decoy u_decoy (
      .clk    (clk),
      .rst_n  (rst_n),
      .in     (rec),
      .out    (rec_classed),
      .tap    (decoy_tap),
      .verdict(verdict),
      .ctl    (decoy_ctl)
  );

  abq_sift u_sift (
      .clk     (clk),
      .rst_n   (rst_n),
      .in      (rec_classed),
      .out     (rec_dma),
      .ctl     (sift_ctl),
      .snapshot(stats_ctl),
      .tap     (decoy_tap)
  );

  abq_dma #(
      .BUFFER_BEATS(DMA_BUFFER_BEATS),
      .MAX_BURSTS  (MAX_BURSTS)
  ) u_dma (
      .clk  (clk),
      .rst_n(rst_n),
      .rec  (rec_dma),
      .ctl  (dma_ctl),
      .axi  (axi)
  );

  // Statistics
  abq_stats u_stats (
      .clk(clk),
      .rst_n(rst_n),
      .rec(rec),
      .lanes(lanes),
      .slip_pulse(fsync_ctl.fs_slip_pulse),
      .lock_lost_pulse(servo_ctl.lock_lost_pulse),
      .ctl(stats_ctl)
  );

  // Gates for the detectors
  abq_gate_gen u_gate_gen (
      .clk       (clk),
      .rst_n     (rst_n),
      .count     (count),
      .epoch     (epoch),
      .raw       (raw),
      .snapshot  (stats_ctl),
      .ctl       (gate_ctl),
      .gate_valid(gate_valid),
      .gate_code (gate_code),
      .gate_width(gate_width)
  );

  // Registers and interrupt
  abq_csr u_csr (
      .clk  (clk),
      .rst_n(rst_n),
      .apb  (apb),
      .tdc  (tdc_ctl),
      .merge(merge_ctl),
      .servo(servo_ctl),
      .slot (slot_ctl),
      .dma  (dma_ctl),
      .fsync(fsync_ctl),
      .stats(stats_ctl),
      .gate (gate_ctl),
      .sift (sift_ctl),
      .decoy(decoy_ctl),
      .irq  (irq)
  );

endmodule
