// Sifting registers: RUN in, status and the counts of the last snapshot out
interface abq_sift_ctl_if;
  import abq_pkg::*;

  logic run;
  logic busy;
  logic active;
  logic [SIFT_COUNTERS-1:0][SIFT_COUNTER_W-1:0] counts;

  modport csr(input busy, input active, input counts, output run);
  modport sift(output busy, output active, output counts, input run);
endinterface
