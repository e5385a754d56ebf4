// APB4 register file of the receiver
//
// The completer decodes a transfer in its setup cycle, registers the read
// data and the error, and answers with PREADY in the first access cycle. A
// write takes effect at the edge that ends the access. TBL_DATA and RESID_DATA
// instead send one request to their unit and hold PREADY low until it
// answers. The registers live in one bank per unit, and each bank returns its
// read image and error for the address on the bus.
module abq_csr (
    input logic clk,
    input logic rst_n,
    abq_apb_if.completer apb,
    abq_tdc_ctl_if.csr tdc,
    abq_merge_ctl_if.csr merge,
    abq_servo_ctl_if.csr servo,
    abq_slot_ctl_if.csr slot,
    abq_dma_ctl_if.csr dma,
    abq_fsync_ctl_if.csr fsync,
    abq_stats_ctl_if.csr stats,
    abq_gate_ctl_if.csr gate,
    abq_sift_ctl_if.csr sift,
    abq_decoy_ctl_if.csr decoy,
    output logic irq
);
  import abq_pkg::*;

  typedef enum logic [1:0] {
    APB_IDLE,
    APB_WAIT,
    APB_DONE
  } apb_state_e;

  apb_state_e state;
  logic [APB_DATA_W-1:0] rdata_q;
  logic error_q;

  // Bus access
  logic [APB_DATA_W-1:0] wmask;
  logic decode;
  logic read_sample;
  logic write_commit;
  logic table_start;
  logic [APB_DATA_W-1:0] read_data;
  logic access_error;

  // Banks
  logic [APB_DATA_W-1:0] core_rdata;
  logic core_hit;
  logic core_read_only;
  logic [APB_DATA_W-1:0] irq_rdata;
  logic irq_hit;
  logic [APB_DATA_W-1:0] tdc_rdata;
  logic tdc_hit;
  logic tdc_error;
  logic [APB_DATA_W-1:0] servo_rdata;
  logic servo_hit;
  logic servo_error;
  logic [APB_DATA_W-1:0] slot_rdata;
  logic slot_hit;
  logic slot_error;
  logic fs_hist_drop;
  logic [APB_DATA_W-1:0] dma_rdata;
  logic dma_hit;
  logic dma_error;
  logic [APB_DATA_W-1:0] stats_rdata;
  logic stats_hit;
  logic stats_error;
  logic [APB_DATA_W-1:0] gate_rdata;
  logic gate_hit;
  logic gate_error;
  logic [APB_DATA_W-1:0] sift_rdata;
  logic sift_hit;
  logic sift_error;
  logic sift_write;
  logic [APB_DATA_W-1:0] decoy_rdata;
  logic decoy_hit;
  logic decoy_error;
  logic decoy_table_hit;
  logic decoy_table_start;
  logic decoy_table_done;
  logic [APB_DATA_W-1:0] decoy_table_rdata;
  logic decoy_busy;

  logic table_hit;
  logic table_done;
  logic table_error;
  logic [TABLE_W-1:0] table_rdata;
  logic resid_hit;
  logic resid_start;
  logic resid_done;
  logic [APB_DATA_W-1:0] resid_rdata;

  logic run;
  logic dma_idle;
  logic [IRQ_W-1:0] cause_set;

  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [IRQ_W-1:0] irq_cause;
  logic [IRQ_W-1:0] irq_mask;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int b = 0; b < APB_DATA_W / 8; b++) begin
      wmask[8*b+:8] = {8{apb.pstrb[b]}};
    end
  end

  assign decode = state == APB_IDLE && apb.psel;
  assign read_sample = decode && !apb.pwrite;
  assign table_start = decode && table_hit;
  assign resid_start = decode && resid_hit;
  assign decoy_table_start = decode && decoy_table_hit;
  assign write_commit = state == APB_DONE && apb.psel && apb.penable && apb.pwrite && !error_q;

  // Completer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state   <= APB_IDLE;
      rdata_q <= '0;
      error_q <= 1'b0;
    end else begin
      case (state)
        APB_IDLE: begin
          if (apb.psel) begin
            rdata_q <= read_data;
            error_q <= access_error;
            state   <= table_start || resid_start || decoy_table_start ? APB_WAIT : APB_DONE;
          end
        end
        APB_WAIT: begin
          if (table_done) begin
            rdata_q <= APB_DATA_W'(table_rdata);
            error_q <= table_error;
            state   <= APB_DONE;
          end else if (resid_done) begin
            rdata_q <= resid_rdata;
            error_q <= 1'b0;
            state   <= APB_DONE;
          end else if (decoy_table_done) begin
            rdata_q <= decoy_table_rdata;
            error_q <= 1'b0;
            state   <= APB_DONE;
          end
        end
        default: state <= APB_IDLE;
      endcase
    end
  end

  // PREADY is gated by the reset so that no transfer completes while the
  // registers behind it are held in reset.
  assign apb.pready = state == APB_DONE && rst_n;
  assign apb.pslverr = apb.pready && error_q;
  assign apb.prdata = rdata_q;

  assign read_data = core_rdata | irq_rdata | tdc_rdata | servo_rdata | slot_rdata | dma_rdata
      | stats_rdata | gate_rdata | sift_rdata | decoy_rdata;
  assign access_error = !(core_hit || irq_hit || tdc_hit || servo_hit || slot_hit || dma_hit
      || stats_hit || gate_hit || sift_hit || decoy_hit) || (apb.pwrite && core_hit && core_read_only)
      || tdc_error || servo_error || slot_error || dma_error || stats_error || gate_error
      || sift_error || decoy_error;

  // The decoy counters are busy while the fall of the run state is inside
  // them: already low at the slot map's output, still high in a stage
  assign decoy_busy = !slot.run_state && decoy.run_inside;

  // Idle as firmware reads it: the DMA idle, the sifting unit empty, and
  // with RUN = 0 no record of the run left in the decoy counters, at the
  // sifting unit's input or on its way past it. The run state inside the
  // decoy counters and the sifting unit's copy of it show that until the
  // fall has passed them. The DMA's error state drops such records, so
  // they leave IDLE set there.
  assign dma_idle = dma.idle && !sift.busy
      && (run || dma.error || !(sift.run_seen || decoy.run_inside));

  // Identity, RUN and STATUS
  always_comb begin
    core_rdata = '0;
    core_hit = 1'b1;
    core_read_only = 1'b1;
    case (apb.paddr)
      REG_ID: core_rdata = ID_VALUE;
      REG_VERSION: core_rdata = VERSION_VALUE;
      REG_RUN: begin
        core_rdata[0]  = run;
        core_read_only = 1'b0;
      end
      REG_STATUS: begin
        core_rdata[0] = tdc.tables_ready;
        core_rdata[1] = dma_idle;
        core_rdata[2] = dma.error;
        core_rdata[3] = servo.locked;
        core_rdata[4] = fsync.fs_locked;
        core_rdata[5] = tdc.cal_busy;
        core_rdata[6] = servo.acq_busy;
        core_rdata[7] = slot.offset_pending;
        core_rdata[12:8] = dma.bursts_outstanding;
      end
      default: core_hit = 1'b0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run <= 1'b0;
    end else if (write_commit && apb.paddr == REG_RUN && apb.pstrb[0]) begin
      run <= apb.pwdata[0];
    end
  end

  // Interrupt causes
  always_comb begin
    cause_set = '0;
    cause_set[IRQ_RING] = dma.ring_pulse;
    cause_set[IRQ_DMA_ERROR] = dma.error_pulse;
    cause_set[IRQ_RING_DROP] = dma.ring_drop_pulse;
    cause_set[IRQ_BUFFER_DROP] = dma.buffer_drop_pulse;
    cause_set[IRQ_MERGE_OVERFLOW] = |merge.overflow;
    cause_set[IRQ_PRELOAD_REFUSED] = tdc.preload_refused;
    cause_set[IRQ_CAL_DONE] = tdc.cal_done_pulse;
    cause_set[IRQ_ACQ_DONE] = servo.acq_done_pulse;
    cause_set[IRQ_ACQ_FAIL] = servo.acq_fail_pulse;
    cause_set[IRQ_LOCK_GAINED] = servo.lock_gained_pulse;
    cause_set[IRQ_LOCK_LOST] = servo.lock_lost_pulse;
    cause_set[IRQ_FRAME_LOCK] = fsync.fs_lock_pulse;
    cause_set[IRQ_FRAME_MISS] = fsync.fs_miss_pulse;
    cause_set[IRQ_SLIP] = fsync.fs_slip_pulse;
    cause_set[IRQ_SNAPSHOT] = stats.snapshot_pulse;
    cause_set[IRQ_HIST_DROP] = stats.hist_drop_pulse || fs_hist_drop;
    cause_set[IRQ_GATE_LATE] = gate.late_pulse;
    cause_set[IRQ_DECOY_DONE] = decoy.done_pulse;
    cause_set[IRQ_DECOY_OVERRUN] = decoy.overrun_pulse;
    cause_set[IRQ_PILOT_SWITCH] = servo.switch_pulse;
  end

  abq_csr_irq u_irq (
      .clk         (clk),
      .rst_n       (rst_n),
      .addr        (apb.paddr),
      .wdata       (apb.pwdata[IRQ_W-1:0]),
      .wmask       (wmask[IRQ_W-1:0]),
      .write_commit(write_commit),
      .rdata       (irq_rdata),
      .hit         (irq_hit),
      .cause_set   (cause_set),
      .cause       (irq_cause),
      .mask        (irq_mask),
      .irq         (irq)
  );

  abq_csr_tdc u_tdc (
      .clk         (clk),
      .rst_n       (rst_n),
      .addr        (apb.paddr),
      .write       (apb.pwrite),
      .wdata       (apb.pwdata),
      .wmask       (wmask),
      .read_sample (read_sample),
      .write_commit(write_commit),
      .rdata       (tdc_rdata),
      .hit         (tdc_hit),
      .error       (tdc_error),
      .table_hit   (table_hit),
      .table_start (table_start),
      .table_done  (table_done),
      .table_error (table_error),
      .table_rdata (table_rdata),
      .run         (run),
      .tdc         (tdc),
      .merge       (merge)
  );

  abq_csr_servo u_servo (
      .clk         (clk),
      .rst_n       (rst_n),
      .addr        (apb.paddr),
      .write       (apb.pwrite),
      .wdata       (apb.pwdata),
      .wmask       (wmask),
      .write_commit(write_commit),
      .rdata       (servo_rdata),
      .hit         (servo_hit),
      .error       (servo_error),
      .servo       (servo)
  );

  abq_csr_slot u_slot (
      .clk         (clk),
      .rst_n       (rst_n),
      .addr        (apb.paddr),
      .write       (apb.pwrite),
      .wdata       (apb.pwdata),
      .wmask       (wmask),
      .read_sample (read_sample),
      .write_commit(write_commit),
      .rdata       (slot_rdata),
      .hit         (slot_hit),
      .error       (slot_error),
      .run         (run),
      .sift_write  (sift_write),
      .slot        (slot),
      .fsync       (fsync),
      .fs_hist_drop(fs_hist_drop)
  );

  abq_csr_dma u_dma (
      .clk         (clk),
      .rst_n       (rst_n),
      .addr        (apb.paddr),
      .write       (apb.pwrite),
      .wdata       (apb.pwdata),
      .wmask       (wmask),
      .write_commit(write_commit),
      .rdata       (dma_rdata),
      .hit         (dma_hit),
      .error       (dma_error),
      .run         (run),
      .idle        (dma_idle),
      .dma         (dma)
  );

  abq_csr_stats u_stats (
      .clk         (clk),
      .rst_n       (rst_n),
      .addr        (apb.paddr),
      .write       (apb.pwrite),
      .wdata       (apb.pwdata),
      .wmask       (wmask),
      .write_commit(write_commit),
      .rdata       (stats_rdata),
      .hit         (stats_hit),
      .error       (stats_error),
      .resid_hit   (resid_hit),
      .resid_start (resid_start),
      .resid_done  (resid_done),
      .resid_rdata (resid_rdata),
      .stats       (stats)
  );

  abq_csr_gate u_gate (
      .clk         (clk),
      .rst_n       (rst_n),
      .addr        (apb.paddr),
      .write       (apb.pwrite),
      .wdata       (apb.pwdata),
      .wmask       (wmask),
      .write_commit(write_commit),
      .rdata       (gate_rdata),
      .hit         (gate_hit),
      .error       (gate_error),
      .gate        (gate)
  );

  abq_csr_sift u_sift (
      .clk           (clk),
      .rst_n         (rst_n),
      .addr          (apb.paddr),
      .write         (apb.pwrite),
      .wdata         (apb.pwdata),
      .wmask         (wmask),
      .write_commit  (write_commit),
      .rdata         (sift_rdata),
      .hit           (sift_hit),
      .error         (sift_error),
      .sift          (sift),
      .decoy_busy    (decoy_busy),
      .settings      (slot.sift),
      .settings_write(sift_write)
  );

  abq_csr_decoy u_decoy (
      .clk           (clk),
      .rst_n         (rst_n),
      .addr          (apb.paddr),
      .write         (apb.pwrite),
      .wdata         (apb.pwdata),
      .wmask         (wmask),
      .write_commit  (write_commit),
      .rdata         (decoy_rdata),
      .hit           (decoy_hit),
      .error         (decoy_error),
      .table_hit     (decoy_table_hit),
      .table_start   (decoy_table_start),
      .table_done    (decoy_table_done),
      .table_rdata   (decoy_table_rdata),
      .counting      (slot.decoy_enable),
      .decoy         (decoy),
      .settings      (slot.decoy),
      .settings_write(slot.decoy_write)
  );

endmodule
