// Merge status
interface abq_merge_ctl_if;
  import abq_pkg::*;

  logic [NUM_INPUTS-1:0] overflow;
  logic [NUM_INPUTS-1:0] pending;

  modport csr(input overflow, input pending);
  modport merge(output overflow, output pending);
endinterface
