// Clock, reset and bench controls of the register-file testbench
interface tb_abq_csr_if;
  logic clk;
  logic rst_n;
  logic irq;
  logic preset;
  int   cycle;
  int   decoy_meetings;
endinterface
