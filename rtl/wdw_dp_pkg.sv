package wdw_dp_pkg;

  import wdw_pkg::*;

  // lane micro-operation, broadcast to every lane of a segment
  typedef struct packed {
    logic        valid;
    logic [63:0] control;
  } dp_uop_t;

  // value a lane puts on the ring
  typedef struct packed {
    logic              valid;
    logic [WORD_W-1:0] value;
  } dp_ring_t;

  // what the ring returns to a lane
  typedef struct packed {
    logic               valid;
    logic [WORD_W-1:0]  value;
    logic               alpha_valid;
    logic [ALPHA_W-1:0] alpha;
  } dp_bcast_t;

  // per-segment ring control from the sequencer
  typedef struct packed {
    logic shift;
    logic alpha_clear;
    logic alpha_accumulate;
    logic alpha_b2_to_b1;
  } dp_ringctl_t;

endpackage
