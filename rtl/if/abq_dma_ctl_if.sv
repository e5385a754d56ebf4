// Registers of the record DMA
interface abq_dma_ctl_if;
  import abq_pkg::*;

  logic [AXI_ADDR_W-1:0] ring_base;
  logic [31:0] ring_size;
  logic [31:0] ring_rd;
  logic wb_enable;
  logic [AXI_ADDR_W-1:0] wb_addr;
  logic [15:0] irq_count;
  logic [23:0] irq_timeout;
  logic error_clear;
  logic [31:0] ring_wr;
  logic idle;
  logic error;
  logic [1:0] error_resp;
  logic [AXI_ADDR_W-1:0] error_addr;
  logic [31:0] drop_ring;
  logic [31:0] drop_buffer;
  logic [31:0] drop_bus;
  logic [4:0] bursts_outstanding;
  logic ring_pulse;
  logic error_pulse;
  logic ring_drop_pulse;
  logic buffer_drop_pulse;

  modport csr(
      output ring_base,
      output ring_size,
      output ring_rd,
      output wb_enable,
      output wb_addr,
      output irq_count,
      output irq_timeout,
      output error_clear,
      input ring_wr,
      input idle,
      input error,
      input error_resp,
      input error_addr,
      input drop_ring,
      input drop_buffer,
      input drop_bus,
      input bursts_outstanding,
      input ring_pulse,
      input error_pulse,
      input ring_drop_pulse,
      input buffer_drop_pulse
  );
  modport dma(
      input ring_base,
      input ring_size,
      input ring_rd,
      input wb_enable,
      input wb_addr,
      input irq_count,
      input irq_timeout,
      input error_clear,
      output ring_wr,
      output idle,
      output error,
      output error_resp,
      output error_addr,
      output drop_ring,
      output drop_buffer,
      output drop_bus,
      output bursts_outstanding,
      output ring_pulse,
      output error_pulse,
      output ring_drop_pulse,
      output buffer_drop_pulse
  );
endinterface
