`include "ftb_assert.svh"

module ftb_writeback_drain
  import ftb_pkg::*;
#(
    localparam int unsigned LaneW = $clog2(NUM_LANES),
    localparam int unsigned BankAddrW = CTX_W + PIX_W - LaneW,
    localparam int unsigned BankW = 4 * FP16_W + DEPTH_W + HINT_W
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                  frame_start_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [   TILES_W-1:0] width_tiles_i,
    input logic [   TILES_W-1:0] height_tiles_i,
    input logic [AXI_ADDR_W-1:0] rgba_base_i,
    input logic [AXI_ADDR_W-1:0] depth_base_i,
    input logic                  hint_write_i,
    input logic [AXI_ADDR_W-1:0] hint_base_i,

    // full work tiles
    input  logic       ready_valid_i,
    output logic       ready_pop_o,
    input  tile_open_t ready_tile_i,

    // tile buffer reads, one address for every bank
    output logic                            bank_read_o,
    output logic [BankAddrW-1:0]            bank_addr_o,
    input  logic [NUM_LANES-1:0][BankW-1:0] bank_rdata_i,

    output logic             ctx_free_valid_o,
    output logic [CTX_W-1:0] ctx_free_o,
    output logic             tile_done_o,
    output logic             write_error_o,
    output logic             hint_write_error_o,

    output logic             aw_valid_o,
    input  logic             aw_ready_i,
    output axi_addr_t        aw_o,
    output logic             w_valid_o,
    input  logic             w_ready_i,
    output axi_wdata_t       w_o,
    input  logic             b_valid_i,
    output logic             b_ready_o,
    input  logic       [1:0] b_resp_i
);

  localparam int unsigned TileNumW = 2 * TILES_W;
  localparam int unsigned TileBeats = RGBA_TILE_BEATS + DEPTH_TILE_BEATS;
  localparam int unsigned HintBeat = TileBeats;
  localparam int unsigned BeatW = $clog2(TileBeats + 1);
  localparam int unsigned RgbaBeatW = $clog2(RGBA_TILE_BEATS);
  localparam int unsigned DepthBeatW = $clog2(DEPTH_TILE_BEATS);
  localparam int unsigned RgbaShift = $clog2(RGBA_TILE_BYTES);
  localparam int unsigned DepthShift = $clog2(DEPTH_TILE_BYTES);
  localparam int unsigned HintShift = $clog2(HINT_TILE_BYTES);
  localparam int unsigned HalfW = HINT_W + 2;
  localparam int unsigned BlockRowW = $clog2(HINT_BLOCK_DIM);
  localparam int unsigned BlocksW = $clog2(HINT_TILE_BLOCKS);
  localparam int unsigned PixelW = 4 * FP16_W;
  localparam int unsigned HintOffset = PixelW + DEPTH_W;
  localparam int unsigned WDepth = 4;
  localparam int unsigned WCountW = $clog2(WDepth + 1);
  localparam int unsigned CtxDepth = 2;
  localparam int unsigned AheadW = 4;
  localparam int unsigned SubW = $clog2(RATE_MAX);
  localparam int unsigned DimW = $clog2(TILE_DIM);
  localparam int unsigned BlockW = PIX_W / 2;
  localparam int unsigned QuadW = DimW - LaneW;
  localparam int unsigned RespW = 2;

  typedef enum logic [1:0] {
    AwIdle,
    AwRgba,
    AwDepth,
    AwHint
  } aw_state_e;

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic             last;
  } ctx_entry_t;

  // registered copies of the frame size and bases, which are held for the whole frame and
  // first read long after the start
  logic [TILES_W-1:0] width_tiles_q;
  logic [TILES_W-1:0] height_tiles_q;
  logic [AXI_ADDR_W-1:0] rgba_base_q;
  logic [AXI_ADDR_W-1:0] depth_base_q;
  logic hint_write_q;
  logic [AXI_ADDR_W-1:0] hint_base_q;
  logic [BeatW-1:0] last_beat;

  always_ff @(posedge clk_i) begin
    width_tiles_q  <= width_tiles_i;
    height_tiles_q <= height_tiles_i;
    rgba_base_q    <= rgba_base_i;
    depth_base_q   <= depth_base_i;
    hint_write_q   <= hint_write_i;
    hint_base_q    <= hint_base_i;
  end

  // the hint beat follows the depth beats when the frame writes hints
  assign last_beat = hint_write_q ? BeatW'(HintBeat) : BeatW'(TileBeats - 1);

  // output tiles of the work tile, in raster order, those past the image edge left out
  logic walk_valid_q;
  logic [CTX_W-1:0] walk_ctx_q;
  rate_e walk_rate_q;
  logic [TILES_W-1:0] walk_x_q;
  logic [TILES_W-1:0] walk_y_q;
  logic [SubW-1:0] walk_i_q;
  logic [SubW-1:0] walk_j_q;
  logic [SubW-1:0] walk_last_i_q;
  logic [SubW-1:0] walk_last_j_q;
  logic walk_advance;
  logic walk_end;
  logic [TILES_W-1:0] cols_left;
  logic [TILES_W-1:0] rows_left;
  logic [TILES_W-1:0] rate_tiles;
  logic start;
  logic prep_valid_q;

  function automatic logic [SubW-1:0] last_sub(input logic [TILES_W-1:0] left,
                                               input logic [TILES_W-1:0] tiles);
    return (left >= tiles) ? SubW'(tiles - 1'b1) : SubW'(left - 1'b1);
  endfunction

  assign rate_tiles = TILES_W'(1) << ready_tile_i.rate;
  assign cols_left = width_tiles_q - ready_tile_i.tile_x;
  assign rows_left = height_tiles_q - ready_tile_i.tile_y;
  assign walk_end = (walk_i_q == walk_last_i_q) && (walk_j_q == walk_last_j_q);
  assign walk_advance = walk_valid_q && (!prep_valid_q || start);
  assign ready_pop_o = ready_valid_i && (!walk_valid_q || (walk_advance && walk_end));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_valid_q  <= 1'b0;
      walk_ctx_q    <= '0;
      walk_rate_q   <= RATE_1;
      walk_x_q      <= '0;
      walk_y_q      <= '0;
      walk_i_q      <= '0;
      walk_j_q      <= '0;
      walk_last_i_q <= '0;
      walk_last_j_q <= '0;
    end else begin
      if (ready_pop_o) begin
        walk_valid_q  <= 1'b1;
        walk_ctx_q    <= ready_tile_i.ctx;
        walk_rate_q   <= ready_tile_i.rate;
        walk_x_q      <= ready_tile_i.tile_x;
        walk_y_q      <= ready_tile_i.tile_y;
        walk_i_q      <= '0;
        walk_j_q      <= '0;
        walk_last_i_q <= last_sub(cols_left, rate_tiles);
        walk_last_j_q <= last_sub(rows_left, rate_tiles);
      end else if (walk_advance) begin
        if (walk_end) begin
          walk_valid_q <= 1'b0;
        end else if (walk_i_q == walk_last_i_q) begin
          walk_i_q <= '0;
          walk_j_q <= walk_j_q + 1'b1;
        end else begin
          walk_i_q <= walk_i_q + 1'b1;
        end
      end
    end
  end

  // output tile number and its place in the work tile
  logic [CTX_W-1:0] prep_ctx_q;
  logic [TileNumW-1:0] prep_num_q;
  logic [SubW-1:0] prep_i_q;
  logic [SubW-1:0] prep_j_q;
  rate_e prep_rate_q;
  logic prep_last_q;
  logic [TILES_W-1:0] walk_tile_x;
  logic [TILES_W-1:0] walk_tile_y;

  assign walk_tile_x = walk_x_q + TILES_W'(walk_i_q);
  assign walk_tile_y = walk_y_q + TILES_W'(walk_j_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prep_valid_q <= 1'b0;
      prep_ctx_q   <= '0;
      prep_num_q   <= '0;
      prep_i_q     <= '0;
      prep_j_q     <= '0;
      prep_rate_q  <= RATE_1;
      prep_last_q  <= 1'b0;
    end else begin
      if (walk_advance) begin
        prep_valid_q <= 1'b1;
        prep_ctx_q   <= walk_ctx_q;
        prep_num_q   <= TileNumW'(width_tiles_q) * TileNumW'(walk_tile_y) + TileNumW'(walk_tile_x);
        prep_i_q     <= walk_i_q;
        prep_j_q     <= walk_j_q;
        prep_rate_q  <= walk_rate_q;
        prep_last_q  <= walk_end;
      end else if (start) begin
        prep_valid_q <= 1'b0;
      end
    end
  end

  // write addresses
  aw_state_e aw_state_q;
  axi_addr_t aw_q;
  logic [TileNumW-1:0] tile_num_q;
  logic aw_take;
  logic active_q;
  logic ctx_in_ready;

  logic last_issue;

  // the next output tile starts as the last beat of the current one issues
  assign aw_take = aw_valid_o && aw_ready_i;
  assign start   = prep_valid_q && (!active_q || last_issue) && (aw_state_q == AwIdle) && ctx_in_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_state_q <= AwIdle;
      aw_q       <= '0;
      tile_num_q <= '0;
    end else begin
      unique case (aw_state_q)
        AwIdle: begin
          if (start) begin
            aw_state_q <= AwRgba;
            aw_q.addr  <= rgba_base_q + (AXI_ADDR_W'(prep_num_q) << RgbaShift);
            aw_q.len   <= AXI_LEN_W'(RGBA_TILE_BEATS - 1);
            tile_num_q <= prep_num_q;
          end
        end
        AwRgba: begin
          if (aw_take) begin
            aw_state_q <= AwDepth;
            aw_q.addr  <= depth_base_q + (AXI_ADDR_W'(tile_num_q) << DepthShift);
            aw_q.len   <= AXI_LEN_W'(DEPTH_TILE_BEATS - 1);
          end
        end
        AwDepth: begin
          if (aw_take) begin
            aw_state_q <= hint_write_q ? AwHint : AwIdle;
            aw_q.addr  <= hint_base_q + (AXI_ADDR_W'(tile_num_q) << HintShift);
            aw_q.len   <= '0;
          end
        end
        AwHint: begin
          if (aw_take) begin
            aw_state_q <= AwIdle;
          end
        end
        default: aw_state_q <= AwIdle;
      endcase
    end
  end

  assign aw_valid_o = aw_state_q != AwIdle;
  assign aw_o = aw_q;

  // beat issue against the room left in the W queue
  logic [CTX_W-1:0] ctx_q;
  logic [SubW-1:0] tile_i_q;
  logic [SubW-1:0] tile_j_q;
  rate_e rate_q;
  logic [BeatW-1:0] beat_q;
  logic issue;
  logic pipe_valid_q;
  logic [BeatW-1:0] pipe_beat_q;
  logic [WCountW-1:0] w_count;
  logic w_in_ready;
  logic [DimW-1:0] beat_row;
  logic [QuadW-1:0] beat_quad;
  logic [BlockW-1:0] block_y;
  logic [QuadW-1:0] block_quad;
  logic [NUM_LANES-1:0][LaneW-1:0] beat_lane;
  logic [NUM_LANES-1:0][LaneW-1:0] pipe_lane_q;

  // a color beat holds 4 pixels of a row; pixel (x, y) of output tile (i, j) takes block
  // ((16 i + x) >> rate, (16 j + y) >> rate), and the beat's blocks share one bank address
  assign beat_row = DimW'(beat_q >> QuadW);
  assign beat_quad = QuadW'(beat_q);
  assign block_y = BlockW'({tile_j_q, beat_row} >> rate_q);
  assign block_quad = QuadW'({tile_i_q, beat_quad} >> rate_q);

  for (genvar m = 0; m < NUM_LANES; m++) begin : g_beat_lane
    assign beat_lane[m] = LaneW'({tile_i_q, beat_quad, LaneW'(m)} >> rate_q);
  end

  assign last_issue = issue && (beat_q == last_beat);
  assign issue = active_q && ((32'(w_count) + 32'(pipe_valid_q)) < WDepth);
  assign bank_read_o = issue && (32'(beat_q) < RGBA_TILE_BEATS);
  assign bank_addr_o = {ctx_q, block_y, block_quad};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      ctx_q        <= '0;
      tile_i_q     <= '0;
      tile_j_q     <= '0;
      rate_q       <= RATE_1;
      beat_q       <= '0;
      pipe_valid_q <= 1'b0;
      pipe_beat_q  <= '0;
      pipe_lane_q  <= '0;
    end else begin
      pipe_valid_q <= issue;
      if (issue) begin
        pipe_beat_q <= beat_q;
        pipe_lane_q <= beat_lane;
      end
      if (start) begin
        active_q <= 1'b1;
        ctx_q    <= prep_ctx_q;
        tile_i_q <= prep_i_q;
        tile_j_q <= prep_j_q;
        rate_q   <= prep_rate_q;
        beat_q   <= '0;
      end else if (issue) begin
        if (beat_q == last_beat) begin
          active_q <= 1'b0;
        end
        beat_q <= beat_q + 1'b1;
      end
    end
  end

  // beat data; depths are gathered while the color beats go out
  logic [DEPTH_TILE_BEATS-1:0][TILE_DIM-1:0][DEPTH_W-1:0] depth_q;
  logic pipe_rgba;
  logic pipe_hint;
  logic [DepthBeatW-1:0] depth_row;
  logic [NUM_LANES-1:0][BankW-1:0] pipe_pixel;
  logic [HINT_TILE_BLOCKS*HINT_TILE_BLOCKS-1:0][HalfW-1:0] hint_beat_q;
  axi_wdata_t beat;

  assign pipe_rgba = 32'(pipe_beat_q) < RGBA_TILE_BEATS;
  assign pipe_hint = 32'(pipe_beat_q) == HintBeat;
  assign depth_row = DepthBeatW'(pipe_beat_q - BeatW'(RGBA_TILE_BEATS));

  for (genvar m = 0; m < NUM_LANES; m++) begin : g_pipe_pixel
    assign pipe_pixel[m] = bank_rdata_i[pipe_lane_q[m]];
  end

  always_ff @(posedge clk_i) begin
    if (pipe_valid_q && pipe_rgba) begin
      for (int m = 0; m < NUM_LANES; m++) begin
        depth_q[pipe_beat_q[RgbaBeatW-1:QuadW]][{
          pipe_beat_q[QuadW-1:0], LaneW'(m)
        }] <= pipe_pixel[m][PixelW+:DEPTH_W];
      end
    end
  end

  always_comb begin
    beat = '0;
    if (pipe_rgba) begin
      for (int m = 0; m < NUM_LANES; m++) begin
        beat.data[m*PixelW+:PixelW] = pipe_pixel[m][PixelW-1:0];
      end
      beat.last = 32'(pipe_beat_q) == RGBA_TILE_BEATS - 1;
    end else if (pipe_hint) begin
      beat.data = hint_beat_q;
      beat.last = 1'b1;
    end else begin
      beat.data = depth_q[depth_row];
      beat.last = 32'(pipe_beat_q) == TileBeats - 1;
    end
  end

  // block minima of the pixel hints. A color beat is one row of one 4x4 block, so a block's
  // minimum is final at its fourth row, long before the tile's hint beat. The hints are
  // registered out of the banks first, and no later stage holds more than two compares.
  logic ha_valid_q;
  logic [NUM_LANES-1:0][HINT_W-1:0] ha_hint_q;
  logic [BlockRowW-1:0] ha_row_q;
  logic [BlocksW-1:0] ha_block_y_q;
  logic [BlocksW-1:0] ha_block_x_q;
  rate_e ha_rate_q;
  logic [1:0][HINT_W-1:0] ha_pair;
  logic hb_valid_q;
  logic [1:0][HINT_W-1:0] hb_pair_q;
  logic [BlockRowW-1:0] hb_row_q;
  logic [BlocksW-1:0] hb_block_y_q;
  logic [BlocksW-1:0] hb_block_x_q;
  rate_e hb_rate_q;
  logic [HINT_TILE_BLOCKS-1:0][HINT_W-1:0] run_q;
  logic [HINT_W-1:0] row_min;
  logic [HINT_W-1:0] block_min;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ha_valid_q <= 1'b0;
      hb_valid_q <= 1'b0;
    end else begin
      ha_valid_q <= pipe_valid_q && pipe_rgba && hint_write_q;
      hb_valid_q <= ha_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pipe_valid_q && pipe_rgba && hint_write_q) begin
      for (int m = 0; m < NUM_LANES; m++) begin
        ha_hint_q[m] <= pipe_pixel[m][HintOffset+:HINT_W];
      end
      ha_row_q     <= BlockRowW'(pipe_beat_q >> QuadW);
      ha_block_y_q <= BlocksW'(pipe_beat_q >> (QuadW + BlockRowW));
      ha_block_x_q <= BlocksW'(pipe_beat_q);
      ha_rate_q    <= rate_q;
    end
    if (ha_valid_q) begin
      hb_pair_q    <= ha_pair;
      hb_row_q     <= ha_row_q;
      hb_block_y_q <= ha_block_y_q;
      hb_block_x_q <= ha_block_x_q;
      hb_rate_q    <= ha_rate_q;
    end
  end

  assign ha_pair[0] = (ha_hint_q[1] < ha_hint_q[0]) ? ha_hint_q[1] : ha_hint_q[0];
  assign ha_pair[1] = (ha_hint_q[3] < ha_hint_q[2]) ? ha_hint_q[3] : ha_hint_q[2];
  assign row_min = (hb_pair_q[1] < hb_pair_q[0]) ? hb_pair_q[1] : hb_pair_q[0];
  assign block_min = (hb_row_q != '0 && run_q[hb_block_x_q] < row_min) ? run_q[hb_block_x_q] : row_min;

  always_ff @(posedge clk_i) begin
    if (hb_valid_q) begin
      run_q[hb_block_x_q] <= block_min;
      if (hb_row_q == '1) begin
        hint_beat_q[{hb_block_y_q, hb_block_x_q}] <= {block_min, hb_rate_q};
      end
    end
  end

  logic w_fifo_valid;

  ftb_fifo #(
      .Width($bits(axi_wdata_t)),
      .Depth(WDepth)
  ) u_w_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (pipe_valid_q),
      .in_ready_o (w_in_ready),
      .in_i       (beat),
      .out_valid_o(w_fifo_valid),
      .out_ready_i(w_valid_o && w_ready_i),
      .out_o      (w_o),
      .count_o    (w_count)
  );

  // a burst's beats wait for its address handshake
  logic [AheadW-1:0] aw_ahead_q;
  logic w_take;
  logic w_burst_end;

  assign w_valid_o = w_fifo_valid && (aw_ahead_q != '0);
  assign w_take = w_valid_o && w_ready_i;
  assign w_burst_end = w_take && w_o.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_ahead_q <= '0;
    end else begin
      aw_ahead_q <= aw_ahead_q + AheadW'(aw_take) - AheadW'(w_burst_end);
    end
  end

  // context released after the last beat of its last output tile
  logic [BeatW-1:0] w_beat_q;
  logic ctx_out_valid;
  ctx_entry_t ctx_out;
  logic tile_sent;
  logic ctx_free_valid_q;
  logic [CTX_W-1:0] ctx_free_q;
  ctx_entry_t ctx_in;

  assign ctx_in.ctx  = prep_ctx_q;
  assign ctx_in.last = prep_last_q;
  assign tile_sent   = w_take && (w_beat_q == last_beat);

  ftb_fifo #(
      .Width($bits(ctx_entry_t)),
      .Depth(CtxDepth)
  ) u_ctx_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (start),
      .in_ready_o (ctx_in_ready),
      .in_i       (ctx_in),
      .out_valid_o(ctx_out_valid),
      .out_ready_i(tile_sent),
      .out_o      (ctx_out),
      .count_o    ()
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_beat_q         <= '0;
      ctx_free_valid_q <= 1'b0;
      ctx_free_q       <= '0;
    end else begin
      if (w_take) begin
        w_beat_q <= tile_sent ? '0 : w_beat_q + 1'b1;
      end
      ctx_free_valid_q <= tile_sent && ctx_out.last;
      if (tile_sent) begin
        ctx_free_q <= ctx_out.ctx;
      end
    end
  end

  assign ctx_free_valid_o = ctx_free_valid_q;
  assign ctx_free_o = ctx_free_q;

  // responses in issue order, two per tile or three with the hint burst
  logic [RespW-1:0] b_index_q;
  logic [RespW-1:0] b_last;
  logic b_error;
  logic tile_done_q;
  logic write_error_q;
  logic hint_write_error_q;

  assign b_ready_o = 1'b1;
  assign b_last = hint_write_q ? RespW'(2) : RespW'(1);
  assign b_error = b_valid_i && (b_resp_i != AXI_RESP_OKAY);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_index_q          <= '0;
      tile_done_q        <= 1'b0;
      write_error_q      <= 1'b0;
      hint_write_error_q <= 1'b0;
    end else begin
      if (b_valid_i) begin
        b_index_q <= (b_index_q == b_last) ? '0 : b_index_q + 1'b1;
      end
      tile_done_q        <= b_valid_i && (b_index_q == b_last);
      write_error_q      <= b_error;
      hint_write_error_q <= b_error && (b_index_q == RespW'(2));
    end
  end

  assign tile_done_o        = tile_done_q;
  assign write_error_o      = write_error_q;
  assign hint_write_error_o = hint_write_error_q;

  // checks
  `FTB_ASSERT_HS(aw_hs, aw_valid_o, aw_ready_i, aw_o)
  `FTB_ASSERT_HS(w_hs, w_valid_o, w_ready_i, w_o)
  `FTB_ASSERT(w_room, pipe_valid_q |-> w_in_ready)
  `FTB_ASSERT(
      w_last_place,
      w_take |-> (w_o.last == ((32'(w_beat_q) == RGBA_TILE_BEATS - 1) || (32'(w_beat_q) >= TileBeats - 1))))
  `FTB_ASSERT(hint_beat_when_on, w_take && 32'(w_beat_q) == HintBeat |-> hint_write_q)
  `FTB_ASSERT(hint_address_when_on, aw_valid_o && aw_state_q == AwHint |-> hint_write_q)
  `FTB_ASSERT(hint_minima_settled, pipe_valid_q && pipe_hint |-> !ha_valid_q && !hb_valid_q)
  for (genvar pair = 0; pair < 2; pair++) begin : g_pair_checks
    `FTB_ASSERT(
        pair_min_bound,
        ha_valid_q |-> ha_pair[pair] <= ha_hint_q[2*pair] && ha_pair[pair] <= ha_hint_q[2*pair+1])
    `FTB_ASSERT(
        pair_min_of_inputs,
        ha_valid_q |-> ha_pair[pair] == ha_hint_q[2*pair] || ha_pair[pair] == ha_hint_q[2*pair+1])
  end
  `FTB_ASSERT(
      block_min_bound,
      hb_valid_q |-> block_min <= row_min && (hb_row_q == '0 || block_min <= run_q[hb_block_x_q]))
  `FTB_ASSERT(
      block_min_of_inputs,
      hb_valid_q |-> block_min == row_min || (hb_row_q != '0 && block_min == run_q[hb_block_x_q]))
  `FTB_ASSERT(hint_burst_one_beat, aw_valid_o && aw_state_q == AwHint |-> aw_o.len == '0)
  `FTB_ASSERT(response_index, b_index_q <= b_last)
  `FTB_ASSERT(tile_sent_ctx, tile_sent |-> ctx_out_valid)
  `FTB_ASSERT(aw_ahead_bound, !(aw_take && aw_ahead_q == '1))
  `FTB_ASSERT(w_after_aw, w_take |-> aw_ahead_q != '0)
  `FTB_ASSERT_KNOWN(aw_valid_known, aw_valid_o)
  `FTB_ASSERT_KNOWN(w_valid_known, w_valid_o)
  `FTB_ASSERT(walk_tile_inside,
              walk_valid_q |-> walk_tile_x < width_tiles_q && walk_tile_y < height_tiles_q)
  `FTB_ASSERT(
      ready_tile_inside,
      ready_pop_o |-> ready_tile_i.tile_x < width_tiles_q && ready_tile_i.tile_y < height_tiles_q && ready_tile_i.rate != 2'd3)
  `FTB_ASSERT(start_drained, start && active_q |-> last_issue)

`ifndef FTB_NO_ASSERT
  // output tiles started in this frame, by position, kept for the checks only; a frame
  // start checks that the frame before it, if there was one since reset, wrote every tile of
  // its image
  localparam int unsigned MaxTiles = 2 ** (2 * TILES_W);

  logic tile_written_q[MaxTiles];
  logic [TileNumW:0] tiles_written_q;
  logic frame_seen_q;
  logic [TILES_W-1:0] prep_x_q;
  logic [TILES_W-1:0] prep_y_q;
  logic [TileNumW-1:0] prep_place;

  always_ff @(posedge clk_i) begin
    if (walk_advance) begin
      prep_x_q <= walk_tile_x;
      prep_y_q <= walk_tile_y;
    end
  end

  assign prep_place = {prep_y_q, prep_x_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int n = 0; n < MaxTiles; n++) begin
        tile_written_q[n] <= 1'b0;
      end
      tiles_written_q <= '0;
      frame_seen_q <= 1'b0;
    end else if (frame_start_i) begin
      for (int n = 0; n < MaxTiles; n++) begin
        tile_written_q[n] <= 1'b0;
      end
      tiles_written_q <= '0;
      frame_seen_q <= 1'b1;
    end else if (start) begin
      tile_written_q[prep_place] <= 1'b1;
      tiles_written_q <= tiles_written_q + 1'b1;
    end
  end

  `FTB_ASSERT(tile_inside, start |-> prep_x_q < width_tiles_q && prep_y_q < height_tiles_q)
  `FTB_ASSERT(tile_once, start |-> !tile_written_q[prep_place])
  `FTB_ASSERT(
      tile_number,
      start |-> prep_num_q == TileNumW'(width_tiles_q) * TileNumW'(prep_y_q) + TileNumW'(prep_x_q))
  `FTB_ASSERT(
      frame_tiles_all,
      frame_start_i && frame_seen_q |-> 32'(tiles_written_q) == 32'(width_tiles_q) * 32'(height_tiles_q))
  `FTB_ASSERT(no_start_at_frame_start, !(frame_start_i && start))

  // hint burst address from the position of the tile last started, which the address
  // state machine holds until its hint burst has gone
  logic [TILES_W-1:0] issue_x_q;
  logic [TILES_W-1:0] issue_y_q;
  logic [AXI_ADDR_W-1:0] hint_address;

  always_ff @(posedge clk_i) begin
    if (start) begin
      issue_x_q <= prep_x_q;
      issue_y_q <= prep_y_q;
    end
  end

  assign hint_address = hint_base_i + AXI_ADDR_W'(HINT_TILE_BYTES)
      * (AXI_ADDR_W'(width_tiles_i) * AXI_ADDR_W'(issue_y_q) + AXI_ADDR_W'(issue_x_q));

  `FTB_ASSERT(hint_address_of_tile,
              aw_valid_o && aw_state_q == AwHint |-> aw_o.addr == hint_address)

  // block minima rebuilt from the pixel hints of each color beat, and the rate of the beat
  localparam int unsigned Blocks = HINT_TILE_BLOCKS * HINT_TILE_BLOCKS;

  logic [HINT_W-1:0] beat_hint_min;
  logic [DimW-1:0] shadow_row;
  logic [BlocksW-1:0] shadow_block_x;
  logic [BlocksW-1:0] shadow_block_y;
  logic [Blocks-1:0][HINT_W-1:0] shadow_min_q;
  rate_e pipe_rate_q;
  logic [Blocks-1:0][HINT_W-1:0] sent_min;
  logic [Blocks-1:0][1:0] sent_code;

  always_comb begin
    beat_hint_min = pipe_pixel[0][HintOffset+:HINT_W];
    for (int m = 1; m < NUM_LANES; m++) begin
      if (pipe_pixel[m][HintOffset+:HINT_W] < beat_hint_min) begin
        beat_hint_min = pipe_pixel[m][HintOffset+:HINT_W];
      end
    end
  end

  assign shadow_row = DimW'(pipe_beat_q >> QuadW);
  assign shadow_block_x = BlocksW'(pipe_beat_q);
  assign shadow_block_y = BlocksW'(shadow_row >> BlockRowW);

  always_ff @(posedge clk_i) begin
    if (issue) begin
      pipe_rate_q <= rate_q;
    end
    if (pipe_valid_q && pipe_rgba) begin
      if (shadow_row[BlockRowW-1:0] == '0
          || beat_hint_min < shadow_min_q[{shadow_block_y, shadow_block_x}]) begin
        shadow_min_q[{shadow_block_y, shadow_block_x}] <= beat_hint_min;
      end
    end
  end

  for (genvar block = 0; block < Blocks; block++) begin : g_sent
    assign sent_min[block]  = beat.data[HalfW*block+2+:HINT_W];
    assign sent_code[block] = beat.data[HalfW*block+:2];
  end

  `FTB_ASSERT(hint_beat_minima, pipe_valid_q && pipe_hint |-> sent_min == shadow_min_q)
  `FTB_ASSERT(hint_beat_codes, pipe_valid_q && pipe_hint |-> sent_code == {Blocks{2'(pipe_rate_q)}})

  // kind of every burst in issue order, taken off by the responses, which keep that order
  localparam int unsigned KindsDepth = 32;
  localparam int unsigned KindsW = $clog2(KindsDepth);

  logic aw_handshake;
  logic [KindsDepth-1:0] kind_hint_q;
  logic [KindsW-1:0] kinds_head_q;
  logic [KindsW-1:0] kinds_tail_q;
  logic [KindsW:0] kinds_count_q;
  logic hint_error_due_q;

  assign aw_handshake = aw_valid_o && aw_ready_i;

  always_ff @(posedge clk_i) begin
    if (aw_handshake) begin
      kind_hint_q[kinds_tail_q] <= aw_state_q == AwHint;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kinds_head_q     <= '0;
      kinds_tail_q     <= '0;
      kinds_count_q    <= '0;
      hint_error_due_q <= 1'b0;
    end else begin
      kinds_tail_q <= kinds_tail_q + KindsW'(aw_handshake);
      kinds_head_q <= kinds_head_q + KindsW'(b_valid_i);
      kinds_count_q <= kinds_count_q + (KindsW + 1)'(aw_handshake) - (KindsW + 1)'(b_valid_i);
      hint_error_due_q <= b_valid_i && b_resp_i != AXI_RESP_OKAY && kind_hint_q[kinds_head_q];
    end
  end

  // more than KindsDepth bursts awaiting their responses would overwrite the oldest kind
  `FTB_ASSERT(burst_kinds_room, 32'(kinds_count_q) <= KindsDepth)
  `FTB_ASSERT(hint_error_of_burst, hint_write_error_o == hint_error_due_q)
`endif

endmodule
