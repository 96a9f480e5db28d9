package ftb_marcher_pkg;

  import ftb_pkg::*;

  parameter int unsigned GRID_PHASE_W = 3;
  parameter int unsigned SEEN_W = $clog2(SEG_MAX + 1);

  // phase is the grid index modulo 8 of the next point, anchored and prev tell whether the
  // interval of the last point walked and the one before it are occupied
  typedef struct packed {
    logic [GRID_PHASE_W-1:0] phase;
    logic                    enter;
    logic                    gap;
    logic                    anchored;
    logic                    prev;
  } interval_t;

  parameter interval_t INTERVAL_START = '{
      phase: '0,
      enter: 1'b1,
      gap: 1'b1,
      anchored: 1'b0,
      prev: 1'b0
  };

  // main cursor
  typedef struct packed {
    logic [FIX_W-1:0]        t;
    interval_t               walk;
    logic [SEEN_W-1:0]       seen;
    logic [GRID_PHASE_W-1:0] anchor;
    logic [SEEN_W-1:0]       prop_n;
    prop_counts_t            codes;
  } cursor_t;

endpackage
