// Firmware's side of the decoy counters: reads each held result, logs it and releases it
module abq_tb_decoy
  import abq_pkg::*;
(
    input logic clk,
    input logic irq
);
  localparam int COUNTS = 17;
  localparam int STAT_HELD = 0;

  // Behaviour set by the script
  bit enabled = 0;
  int poll_interval = 16;
  bit irq_log = 0;
  // Make the access in the first cycle after each reset a DECOY_TBL_DATA read
  bit reset_access = 0;

  bit busy = 0;
  longint last_poll = 0;
  longint results = 0;
  longint releases = 0;

  // Close-cycle sweep: the interrupt line as the ruler of each window's closing cycle
  longint irq_rise = -1;
  logic irq_before = 1'b0;

  task automatic configure(input string key, input longint value);
    case (key)
      "enable": enabled = value != 0;
      "poll_interval": poll_interval = int'(value);
      "irq_log": irq_log = value != 0;
      "reset_access": reset_access = value != 0;
      "read": read_result(value != 0, "script");
      "sweep": sweep(int'(value));
      default: abq_tb_pkg::fail($sformatf("unknown decoy key %s", key));
    endcase
  endtask

  function automatic void check_error(input logic error, input string what);
    if (error !== 1'b0) abq_tb_pkg::fail($sformatf("decoy reader: %s got PSLVERR", what));
  endfunction

  // Read the result registers in order; with do_release, only a held result, which is
  // then released. The log line gives the first read's setup cycle and the release's.
  task automatic read_result(input bit do_release, input string label);
    logic [31:0] stat;
    logic [31:0] frames;
    logic [31:0] first_lo;
    logic [31:0] first_hi;
    logic [31:0] overrun;
    logic [31:0] counts[COUNTS];
    logic error;
    int unsigned generation;
    longint start;
    longint release_setup;
    string text;
    while (busy) @(posedge clk);
    busy = 1;
    generation = abq_tb_pkg::reset_generation;
    u_apb.read(REG_DECOY_STAT, stat, error);
    check_error(error, "DECOY_STAT");
    start = u_apb.setup_cycle;
    if (do_release && !stat[STAT_HELD]) begin
      busy = 0;
      return;
    end
    u_apb.read(REG_DECOY_FRAMES, frames, error);
    check_error(error, "DECOY_FRAMES");
    u_apb.read(REG_DECOY_FIRST_LO, first_lo, error);
    check_error(error, "DECOY_FIRST_LO");
    u_apb.read(REG_DECOY_FIRST_HI, first_hi, error);
    check_error(error, "DECOY_FIRST_HI");
    for (int n = 0; n < COUNTS; n++) begin
      u_apb.read(REG_DECOY_COUNT0 + APB_ADDR_W'(4 * n), counts[n], error);
      check_error(error, "DECOY_COUNT");
    end
    u_apb.read(REG_DECOY_OVERRUN, overrun, error);
    check_error(error, "DECOY_OVERRUN");
    release_setup = -1;
    if (do_release) begin
      u_apb.write(REG_DECOY_RELEASE, 32'h1, error);
      check_error(error, "DECOY_RELEASE");
      release_setup = u_apb.setup_cycle;
      releases++;
      // Clear the causes so that the next window's cause raises irq again
      if (irq_log) clear_causes();
    end
    if (generation != abq_tb_pkg::reset_generation) begin
      abq_tb_pkg::seen($sformatf("event decoy_abandoned %0d", start));
      busy = 0;
      return;
    end
    text = $sformatf("event decoy_result %s %0d %0d %08h %08h %08h %08h %08h", label, start,
                     release_setup, stat, frames, first_lo, first_hi, overrun);
    for (int n = 0; n < COUNTS; n++) text = {text, $sformatf(" %08h", counts[n])};
    abq_tb_pkg::seen(text);
    results++;
    busy = 0;
  endtask

  // One poll: take a held result
  task automatic poll();
    read_result(1'b1, "poll");
    last_poll = abq_tb_pkg::cycle;
  endtask

  // Last look once the run has stopped, so the window that the end of the run closed
  // is logged too
  task automatic final_poll();
    if (enabled) poll();
  endtask

  // Release in and around the closing cycle of a window. The DECOY_DONE and DECOY_OVERRUN
  // causes are the only ones enabled, so irq rises 3 cycles after every closing cycle.
  // Each round frees the held result and lets window A load and window B go to an
  // overrun; their rises give the frame period, and window C gets one release aimed at
  // offset -3..+3 of its predicted closing cycle. The rises, the release's setup cycle,
  // the causes and the results after A and C are logged, so the check can place the
  // release against the closing cycle of C.
  task automatic sweep(input int rounds);
    logic [31:0] value;
    logic error;
    longint rises[3];
    longint period;
    longint target;
    longint release_setup;
    int offset;
    for (int round = 0; round < rounds; round++) begin
      u_apb.write(REG_DECOY_RELEASE, 32'h1, error);
      check_error(error, "DECOY_RELEASE");
      for (int close = 0; close < 2; close++) begin
        clear_causes();
        next_rise(rises[close]);
        if (rises[close] < 0) return;
        if (close == 0) read_result(1'b0, "sweep_a");
      end
      period = rises[1] - rises[0];
      offset = round % 7 - 3;
      // The release acts two cycles after its setup cycle
      target = rises[1] + period - 3 + longint'(offset) - 2;
      clear_causes();
      if (abq_tb_pkg::cycle >= target) begin
        abq_tb_pkg::fail($sformatf("decoy sweep: round %0d too late for cycle %0d", round, target));
        return;
      end
      u_apb.acquire();
      while (abq_tb_pkg::cycle < target) @(posedge clk);
      u_apb.transfer(1'b1, REG_DECOY_RELEASE, 32'h1, 4'hF, value, error);
      release_setup = u_apb.setup_cycle;
      u_apb.release_bus();
      check_error(error, "DECOY_RELEASE");
      if (irq_rise <= rises[1] + period / 2) begin
        // C's rise may come in the very cycle the release ends, so look past B's
        next_rise_after(rises[1] + period / 2, rises[2]);
        if (rises[2] < 0) return;
      end else begin
        rises[2] = irq_rise;
      end
      repeat (4) @(posedge clk);
      u_apb.read(REG_IRQ_CAUSE, value, error);
      check_error(error, "IRQ_CAUSE");
      abq_tb_pkg::seen($sformatf("event decoy_sweep %0d %0d %0d %0d %0d %08h", round, rises[0],
                                 rises[1], rises[2], release_setup, value));
      read_result(1'b0, "sweep_c");
    end
    u_apb.write(REG_DECOY_RELEASE, 32'h1, error);
    check_error(error, "DECOY_RELEASE");
  endtask

  // Wait for the next rise of irq
  function automatic bit rise_seen(input longint after);
    return irq_rise > after;
  endfunction

  task automatic next_rise(output longint cycle);
    next_rise_after(abq_tb_pkg::cycle, cycle);
  endtask

  task automatic next_rise_after(input longint after, output longint cycle);
    longint start;
    start = abq_tb_pkg::cycle;
    while (!rise_seen(after) && abq_tb_pkg::cycle - start < 200000) @(posedge clk);
    if (!rise_seen(after)) begin
      abq_tb_pkg::fail("decoy sweep: no window closed");
      cycle = -1;
    end else begin
      cycle = irq_rise;
    end
  endtask

  task automatic clear_causes();
    logic error;
    u_apb.write(REG_IRQ_CAUSE, (32'(1) << IRQ_DECOY_DONE) | (32'(1) << IRQ_DECOY_OVERRUN), error);
    check_error(error, "IRQ_CAUSE");
  endtask

  always @(negedge clk) begin
    if (irq === 1'b1 && irq_before !== 1'b1) begin
      irq_rise = abq_tb_pkg::cycle;
      if (irq_log) abq_tb_pkg::seen($sformatf("event decoy_irq %0d", irq_rise));
    end
    irq_before = irq;
  end

  initial begin
    forever begin
      @(posedge clk);
      if (enabled && !u_host.finished && abq_tb_pkg::cycle - last_poll >= poll_interval) poll();
    end
  end

endmodule
