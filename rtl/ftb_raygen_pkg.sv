package ftb_raygen_pkg;

  import ftb_pkg::*;

  // datapath widths
  parameter int unsigned PIXEL_W = TILES_W + $clog2(TILE_DIM);
  parameter int unsigned HALF_PIXEL_W = PIXEL_W + 1;
  parameter int unsigned COORD_W = HALF_PIXEL_W + 4;
  parameter int unsigned HALF_W = FIX_W / 2;
  parameter int unsigned ROT_PROD_W = FIX_W + HALF_W + 1;
  parameter int unsigned TERM_W = 2 * FIX_W + 1;
  parameter int unsigned DW_W = 27;
  parameter int unsigned N2_W = 52;
  parameter int unsigned N2_EXP_W = $clog2(N2_W);
  parameter int unsigned SEED_W = 16;
  parameter int unsigned SEED_IDX_W = 6;
  parameter int unsigned DIR_EXP_W = $clog2(FIX_W);
  parameter int unsigned ORG_W = FIX_W + 1;
  parameter int unsigned SLAB_W = 56;
  parameter int unsigned T_RANGE_W = FIX_W + 1;
  parameter int unsigned EXTENT_W = BOX_W + 1;

  // issue register to slab result
  parameter int unsigned CAMERA_LATENCY = 9;
  parameter int unsigned NORM_LATENCY = 19;
  parameter int unsigned RECIP_LATENCY = 12;
  parameter int unsigned SLAB_LATENCY = 6;
  parameter int unsigned HIT_LATENCY = 1;
  parameter int unsigned RAY_LATENCY = CAMERA_LATENCY + NORM_LATENCY + RECIP_LATENCY
      + SLAB_LATENCY + HIT_LATENCY;

  // start stage of a hinted ray, behind the join with the hints
  parameter int unsigned START_LATENCY = 8;

  // stage counts from the issue register to each write of the output buffer
  parameter int unsigned DIR_LATENCY = CAMERA_LATENCY + NORM_LATENCY;
  parameter int unsigned INV_LATENCY = DIR_LATENCY + RECIP_LATENCY;

  // output buffer words, written as each part of the ray is known
  typedef struct packed {
    logic [2:0][INV_W-1:0] inv;
    logic [2:0]            parallel;
  } lane_inv_t;

  typedef struct packed {
    logic             hit;
    logic [FIX_W-1:0] t_near;
    logic [FIX_W-1:0] t_far;
  } lane_range_t;

  typedef struct packed {
    logic [CTX_W-1:0]            ctx;
    logic [3:0]                  row;
    logic [1:0]                  group;
    logic [NUM_LANES-1:0]        outside;
    lane_range_t [NUM_LANES-1:0] lane;
  } bundle_range_t;

  // a bundle leaving the start stage, with its hinted rays and their sum of k0
  typedef struct packed {
    logic [CTX_W-1:0]            ctx;
    logic [3:0]                  row;
    logic [1:0]                  group;
    logic [NUM_LANES-1:0]        outside;
    lane_range_t [NUM_LANES-1:0] lane;
    logic [LANE_W:0]             hinted;
    logic [SKIP_W-1:0]           skipped;
  } bundle_start_t;

  // a granted work tile waiting for issue, with its output tiles inside the image per axis
  parameter int unsigned SPAN_W = $clog2(REGION_TILES + 1);

  typedef struct packed {
    logic [CTX_W-1:0]   ctx;
    logic [TILES_W-1:0] tile_x;
    logic [TILES_W-1:0] tile_y;
    rate_e              rate;
    logic [SPAN_W-1:0]  cols;
    logic [SPAN_W-1:0]  rows;
  } work_tile_t;

  // block center in half pixels, 2 X0 + r with X0 = 16 tile + r block; a work tile starts on a
  // multiple of its rate, so the low tile bits are zero and no add is needed
  function automatic logic [HALF_PIXEL_W-1:0] block_center(
      input logic [TILES_W-1:0] tile, input logic [3:0] block, input rate_e rate);
    case (rate)
      RATE_2:  return {tile[TILES_W-1:1], block, 2'b10};
      RATE_4:  return {tile[TILES_W-1:2], block, 3'b100};
      default: return {tile, block, 1'b1};
    endcase
  endfunction

  // output tile of the block within its work tile, from the top two bits of the block index
  function automatic logic [1:0] block_tile(input logic [1:0] block_high, input rate_e rate);
    case (rate)
      RATE_2:  return {1'b0, block_high[1]};
      RATE_4:  return block_high;
      default: return 2'd0;
    endcase
  endfunction

  function automatic logic [FIX_W-1:0] sat_s24(input logic signed [63:0] value);
    if (value > 64'sd8388607) begin
      return 24'h7F_FFFF;
    end else if (value < -64'sd8388608) begin
      return 24'h80_0000;
    end
    return value[FIX_W-1:0];
  endfunction

  // position of the highest set bit, zero for zero
  function automatic logic [N2_EXP_W-1:0] top_bit_n2(input logic [N2_W-1:0] value);
    logic [N2_EXP_W-1:0] position;
    position = '0;
    for (int b = 0; b < N2_W; b++) begin
      if (value[b]) begin
        position = N2_EXP_W'(b);
      end
    end
    return position;
  endfunction

  function automatic logic [DIR_EXP_W-1:0] top_bit_dir(input logic [FIX_W-1:0] value);
    logic [DIR_EXP_W-1:0] position;
    position = '0;
    for (int b = 0; b < FIX_W; b++) begin
      if (value[b]) begin
        position = DIR_EXP_W'(b);
      end
    end
    return position;
  endfunction

endpackage
