package ftb_hint_pkg;

  import ftb_pkg::*;

  // a work tile reads at most 6x6 output tiles: its own r x r and a ring of one
  parameter int unsigned HINT_WINDOW_TILES = RATE_MAX + 2;
  parameter int unsigned HINT_WINDOW_BLOCKS = HINT_WINDOW_TILES * HINT_TILE_BLOCKS;
  parameter int unsigned HINT_HOME_BLOCKS = RATE_MAX * HINT_TILE_BLOCKS;
  parameter int unsigned HINT_SPAN_W = $clog2(HINT_WINDOW_TILES + 1);
  parameter int unsigned HINT_WROW_W = $clog2(HINT_WINDOW_TILES);
  parameter int unsigned HINT_ROW_W = $clog2(HINT_WINDOW_BLOCKS);
  parameter int unsigned HINT_HOME_W = $clog2(HINT_HOME_BLOCKS);

  // beat buffer and look-ahead
  parameter int unsigned HINT_BUF_BEATS = 256;
  parameter int unsigned HINT_BUF_W = $clog2(HINT_BUF_BEATS);
  parameter int unsigned HINT_TILES_AHEAD = 8;
  parameter int unsigned HINT_BEATS_W = $clog2(HINT_WINDOW_TILES * HINT_WINDOW_TILES + 1);

  typedef struct packed {
    logic [TILES_W-1:0] tx;
    logic [TILES_W-1:0] ty;
    rate_e              rate;
  } hint_tile_t;

  // a work tile whose beats are all in the buffer; first is the window tile of the first beat
  typedef struct packed {
    hint_tile_t             tile;
    logic [HINT_BUF_W-1:0]  base;
    logic                   col_first;
    logic [HINT_SPAN_W-1:0] cols;
    logic                   row_first;
    logic [HINT_SPAN_W-1:0] rows;
    logic                   error;
  } hint_job_t;

  // one 4x4 pixel block: its value and whether its code is coarser than the work tile's
  typedef struct packed {
    logic [HINT_W-1:0] value;
    logic              coarse;
  } hint_block_t;

  parameter hint_block_t HINT_BLOCK_NONE = '{value: '1, coarse: 1'b0};

  // a block row of the window on its way through the filter
  typedef struct packed {
    hint_tile_t            tile;
    logic                  error;
    logic [HINT_ROW_W-1:0] row;
  } hint_row_t;

  // the hints of one row of home blocks, handed over per ray
  typedef struct packed {
    logic [HINT_HOME_BLOCKS-1:0][HINT_W-1:0] hint;
    rate_e                                   rate;
    logic                                    last;
  } hint_vrow_t;

  // first output tile and number of tiles of a work tile's ring along one axis, clipped to the
  // image, as the reference of the hint reader's checks
  function automatic int hint_ring_first(logic [TILES_W-1:0] tile);
    return (tile == '0) ? 0 : int'(tile) - 1;
  endfunction

  function automatic int hint_ring_span(logic [TILES_W-1:0] tile, rate_e tile_rate,
                                        logic [TILES_W-1:0] size);
    int last;
    last = int'(tile) + (1 << tile_rate);
    if (last > int'(size) - 1) last = int'(size) - 1;
    return last - hint_ring_first(tile) + 1;
  endfunction

endpackage
