// Sifting registers: status, the run state the unit's input saw in the cycle
// before, and the counts of the last snapshot
interface abq_sift_ctl_if;
  import abq_pkg::*;

  logic run_seen;
  logic busy;
  logic active;
  logic [SIFT_COUNTERS-1:0][SIFT_COUNTER_W-1:0] counts;

  modport csr(input run_seen, input busy, input active, input counts);
  modport sift(output run_seen, output busy, output active, output counts);
endinterface
