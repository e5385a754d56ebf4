// Merge status
interface abq_merge_ctl_if;
  import abq_pkg::*;

  logic [NUM_INPUTS-1:0] overflow;

  modport csr(input overflow);
  modport merge(output overflow);
endinterface
