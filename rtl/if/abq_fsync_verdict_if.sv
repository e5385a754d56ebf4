// Frame sync's verdict on each tracking window, 6 cycles after the record
// interface carries the frame start that closes it; first and next are the
// numbers of the window's first frame and of the frame that closes it
interface abq_fsync_verdict_if;
  import abq_pkg::*;

  typedef fsync_verdict_e verdict_e;

  logic valid;
  verdict_e verdict;
  logic [FRAME_W-1:0] first;
  logic [FRAME_W-1:0] next;

  modport fsync(output valid, output verdict, output first, output next);
  modport decoy(input valid, input verdict, input first, input next);
endinterface
