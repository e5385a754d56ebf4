// Closed sifting groups, in stream order, from the sifting unit to the decoy
// counters. Groups that close in the cycle of a frame start or of the end
// of a run belong to the frame before it.
interface abq_decoy_tap_if;
  import abq_pkg::*;

  typedef enum logic [1:0] {
    TAP_EVENT = 2'd0,
    TAP_SQUASHED = 2'd1,
    TAP_DROPPED = 2'd2
  } tap_kind_e;

  logic [LANES-1:0] valid;
  tap_kind_e [LANES-1:0] kind;
  logic [LANES-1:0][DECOY_CLASS_W-1:0] slot_class;
  logic [LANES-1:0] basis;
  logic frame_start;
  logic run_end;

  modport sift(
      output valid,
      output kind,
      output slot_class,
      output basis,
      output frame_start,
      output run_end
  );
  modport decoy(
      input valid,
      input kind,
      input slot_class,
      input basis,
      input frame_start,
      input run_end
  );
endinterface
