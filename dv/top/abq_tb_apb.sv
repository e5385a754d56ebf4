// APB4 requester with blocking transfer tasks and completer checks
module abq_tb_apb
  import abq_pkg::*;
#(
    // Edges after the LOAD write completes until the count shows PRELOAD
    parameter int LOAD_DELAY = 1,
    // Cycles an access may wait for PREADY
    parameter int READY_TIMEOUT = 1000
) (
    input logic clk,
    input logic rst_n,
    input logic irq,
    output logic psel,
    output logic penable,
    output logic pwrite,
    output logic [APB_ADDR_W-1:0] paddr,
    output logic [APB_DATA_W-1:0] pwdata,
    output logic [APB_DATA_W/8-1:0] pstrb,
    output logic [2:0] pprot,
    input logic [APB_DATA_W-1:0] prdata,
    input logic pready,
    input logic pslverr
);
  bit busy = 0;
  int load_delay = LOAD_DELAY;
  longint transfers = 0;
  int most_waits = 0;

  // Setup cycle of the transfer in progress
  longint setup_cycle = -1;

  // Cycle of the last completed access to the interrupt registers
  longint irq_write_cycle = -100;

  // The line as sampled in the last few cycles, and a pending check of the next one
  logic irq_at[4] = '{1'b0, 1'b0, 1'b0, 1'b0};
  longint irq_check_cycle = -10;
  logic [31:0] irq_cause_read = '0;

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    if ($value$plusargs("load_delay=%d", load_delay)) begin
      abq_tb_pkg::note($sformatf("load delay %0d", load_delay));
    end
  end

  // irq is registered, so it lags the cause register by a cycle, and a read may return
  // the register as it was one cycle before the access completes. Causes only clear
  // by a write, so a masked cause in the read must show on the line in the next cycle,
  // and a read without one means the line was low in the cycle before.
  function automatic void check_cause_read(input logic [31:0] value);
    if (|(value[IRQ_W-1:0] & abq_tb_pkg::irq_mask())) begin
      irq_check_cycle = abq_tb_pkg::cycle + 1;
      irq_cause_read  = value;
    end else if (irq_at[(abq_tb_pkg::cycle+7)%4] === 1'b1) begin
      abq_tb_pkg::fail(
          $sformatf(
          "irq was high with IRQ_CAUSE 0x%08h and IRQ_MASK 0x%05h", value, abq_tb_pkg::irq_mask()));
    end
  endfunction

  // Mirror of what the bench wrote, for the fields the bench relies on
  function automatic void record_write(input logic [APB_ADDR_W-1:0] address,
                                       input logic [APB_DATA_W-1:0] data,
                                       input logic [APB_DATA_W/8-1:0] strobe);
    logic [31:0] value;
    value = abq_tb_pkg::reg_value(address);
    for (int b = 0; b < 4; b++) begin
      if (strobe[b]) value[8*b+:8] = data[8*b+:8];
    end
    case (address)
      REG_IRQ_CAUSE, REG_TB_CTRL, REG_CNT_CTRL, REG_DMA_ERR, REG_ACQ_CTRL: ;
      default: abq_tb_pkg::written[address] = value;
    endcase
    if (address == REG_IRQ_MASK || address == REG_IRQ_CAUSE) begin
      irq_write_cycle = abq_tb_pkg::cycle;
    end
  endfunction

  // Registers whose transfers wait for a table or a histogram bank
  function automatic bit table_address(input logic [APB_ADDR_W-1:0] address);
    return address == REG_TBL_DATA || address == REG_RESID_DATA || address == REG_DECOY_TBL_DATA;
  endfunction

  function automatic void clear_mirror();
    abq_tb_pkg::written.delete();
  endfunction

  // Wait until the bus is free
  task automatic acquire();
    while (busy) @(posedge clk);
    busy = 1;
  endtask

  task automatic release_bus();
    busy = 0;
  endtask

  // Setup phase of a transfer, driven in the cycle that the last rising edge started.
  // Pins change one time unit after the edge, because nonblocking writes from one
  // process in one step are not ordered alike in every simulator.
  task automatic setup_phase(input logic write, input logic [APB_ADDR_W-1:0] address,
                             input logic [APB_DATA_W-1:0] data,
                             input logic [APB_DATA_W/8-1:0] strobe);
    #1;
    setup_cycle = abq_tb_pkg::cycle;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = write ? data : $urandom();
    pstrb = write ? strobe : 4'b0000;
    pprot = 3'b000;
  endtask

  task automatic access_phase();
    #1;
    penable = 1'b1;
  endtask

  // Wait in the access phase for PREADY; returns just after the edge that completes
  // the transfer. Cycles in reset are not waits, and only a transfer held through a
  // reset or one to TBL_DATA or RESID_DATA may wait.
  task automatic complete(input logic write, input logic [APB_ADDR_W-1:0] address,
                          input logic [APB_DATA_W-1:0] data, input logic [APB_DATA_W/8-1:0] strobe,
                          input bit may_wait, output logic [APB_DATA_W-1:0] read_data,
                          output logic error);
    int   waited;
    logic done;
    waited = 0;
    done = 0;
    read_data = '0;
    error = 1'b0;
    while (!done) begin
      @(negedge clk);
      if (rst_n !== 1'b1) begin
        @(posedge clk);
        continue;
      end
      if ($isunknown(pready)) abq_tb_pkg::fail("PREADY is unknown in an access phase");
      if (pready === 1'b1) begin
        done = 1;
        read_data = prdata;
        error = pslverr;
        if ($isunknown(pslverr)) abq_tb_pkg::fail("PSLVERR is unknown at completion");
        if (!write && !pslverr && $isunknown(prdata)) begin
          abq_tb_pkg::fail($sformatf("PRDATA is unknown reading 0x%03h", address));
        end
        if (!write && !pslverr && address == REG_IRQ_CAUSE &&
            abq_tb_pkg::cycle - irq_write_cycle > 2) begin
          check_cause_read(prdata);
        end
        if (write && !pslverr && address == REG_TB_CTRL && strobe[0] && data[0]) begin
          if (!abq_tb_pkg::run_bit() && abq_tb_pkg::reg_value(REG_CH_EN) == 0) begin
            abq_tb_pkg::load_edge = abq_tb_pkg::cycle + 1 + longint'(load_delay);
            abq_tb_pkg::load_value = {
              abq_tb_pkg::reg_value(REG_PRELOAD_HI) [15:0], abq_tb_pkg::reg_value(REG_PRELOAD_LO)
            };
            abq_tb_pkg::seen(
                $sformatf("event load %0d %012h", abq_tb_pkg::cycle + 1, abq_tb_pkg::load_value));
          end
        end
      end else begin
        waited++;
        if (waited > READY_TIMEOUT) begin
          abq_tb_pkg::fail($sformatf("no PREADY for 0x%03h after %0d cycles", address, waited));
          done  = 1;
          error = 1'bx;
        end
      end
      @(posedge clk);
    end
    if (write && error === 1'b0) record_write(address, data, strobe);
    if (write) begin
      abq_tb_pkg::gate_log($sformatf("write %0d %0h %0h %0h %0d", setup_cycle, address, data,
                                     strobe, error === 1'b0 ? 0 : 1));
    end
    if (!table_address(address) && !may_wait && waited > 0) begin
      abq_tb_pkg::fail($sformatf("%0d wait states on 0x%03h", waited, address));
    end
    if (!table_address(address) && !may_wait && waited > most_waits) most_waits = waited;
    transfers++;
    #1;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  // One transfer, called at or just after a rising edge with the bus acquired
  task automatic transfer(input logic write, input logic [APB_ADDR_W-1:0] address,
                          input logic [APB_DATA_W-1:0] data, input logic [APB_DATA_W/8-1:0] strobe,
                          output logic [APB_DATA_W-1:0] read_data, output logic error);
    setup_phase(write, address, data, strobe);
    @(posedge clk);
    access_phase();
    complete(write, address, data, strobe, 1'b0, read_data, error);
  endtask

  task automatic write(input logic [APB_ADDR_W-1:0] address, input logic [APB_DATA_W-1:0] data,
                       output logic error);
    logic [APB_DATA_W-1:0] unused;
    acquire();
    transfer(1'b1, address, data, 4'hF, unused, error);
    release_bus();
  endtask

  task automatic read(input logic [APB_ADDR_W-1:0] address, output logic [APB_DATA_W-1:0] data,
                      output logic error);
    acquire();
    transfer(1'b0, address, '0, 4'h0, data, error);
    release_bus();
  endtask

  // Completer checks
  always @(negedge clk) begin
    irq_at[(abq_tb_pkg::cycle+8)%4] = irq;
    if (abq_tb_pkg::cycle == irq_check_cycle && rst_n === 1'b1 &&
        abq_tb_pkg::cycle - irq_write_cycle > 2 && irq !== 1'b1) begin
      abq_tb_pkg::fail($sformatf(
                       "irq is low after IRQ_CAUSE read 0x%08h with IRQ_MASK 0x%05h",
                       irq_cause_read,
                       abq_tb_pkg::irq_mask()
                       ));
    end
    if (rst_n !== 1'b1 && pready !== 1'b0) begin
      abq_tb_pkg::fail("PREADY is not low while rst_n is low");
    end
  end

endmodule
