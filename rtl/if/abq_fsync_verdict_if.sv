// Frame sync's verdict on each tracking window, a fixed number of cycles
// after the frame start that closes it; first and next are the numbers of
// the window's first frame and of the frame that closes it
interface abq_fsync_verdict_if;
  import abq_pkg::*;

  typedef enum logic [1:0] {
    VERDICT_GOOD = 2'd0,
    VERDICT_BAD = 2'd1,
    VERDICT_SLIP = 2'd2
  } verdict_e;

  logic valid;
  verdict_e verdict;
  logic [FRAME_W-1:0] first;
  logic [FRAME_W-1:0] next;

  modport fsync(output valid, output verdict, output first, output next);
  modport decoy(input valid, input verdict, input first, input next);
endinterface
