`include "ftb_assert.svh"

module ftb_writeback_drain
  import ftb_pkg::*;
#(
    localparam int unsigned LaneW = $clog2(NUM_LANES),
    localparam int unsigned BankAddrW = CTX_W + PIX_W - LaneW,
    localparam int unsigned BankW = 4 * FP16_W + DEPTH_W
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [   TILES_W-1:0] width_tiles_i,
    input logic [AXI_ADDR_W-1:0] rgba_base_i,
    input logic [AXI_ADDR_W-1:0] depth_base_i,

    // full tiles
    input  logic               ready_valid_i,
    output logic               ready_pop_o,
    input  logic [  CTX_W-1:0] ready_ctx_i,
    input  logic [TILES_W-1:0] ready_tile_x_i,
    input  logic [TILES_W-1:0] ready_tile_y_i,

    // tile buffer reads
    output logic                            bank_read_o,
    output logic [BankAddrW-1:0]            bank_addr_o,
    input  logic [NUM_LANES-1:0][BankW-1:0] bank_rdata_i,

    output logic             ctx_free_valid_o,
    output logic [CTX_W-1:0] ctx_free_o,
    output logic             tile_done_o,
    output logic             write_error_o,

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
  localparam int unsigned BeatW = $clog2(TileBeats);
  localparam int unsigned RgbaBeatW = $clog2(RGBA_TILE_BEATS);
  localparam int unsigned DepthBeatW = $clog2(DEPTH_TILE_BEATS);
  localparam int unsigned RgbaShift = $clog2(RGBA_TILE_BYTES);
  localparam int unsigned DepthShift = $clog2(DEPTH_TILE_BYTES);
  localparam int unsigned PixelW = 4 * FP16_W;
  localparam int unsigned WDepth = 4;
  localparam int unsigned WCountW = $clog2(WDepth + 1);
  localparam int unsigned CtxDepth = 2;
  localparam int unsigned AheadW = 4;

  typedef enum logic [1:0] {
    AwIdle,
    AwRgba,
    AwDepth
  } aw_state_e;

  // tile number, from a registered copy of the frame width, which is held for the whole
  // frame and first read long after the start
  logic prep_valid_q;
  logic [CTX_W-1:0] prep_ctx_q;
  logic [TileNumW-1:0] prep_num_q;
  logic [TILES_W-1:0] width_tiles_q;
  logic start;

  always_ff @(posedge clk_i) begin
    width_tiles_q <= width_tiles_i;
  end

  assign ready_pop_o = ready_valid_i && (!prep_valid_q || start);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prep_valid_q <= 1'b0;
      prep_ctx_q   <= '0;
      prep_num_q   <= '0;
    end else begin
      if (ready_pop_o) begin
        prep_valid_q <= 1'b1;
        prep_ctx_q <= ready_ctx_i;
        prep_num_q   <= TileNumW'(width_tiles_q) * TileNumW'(ready_tile_y_i)
            + TileNumW'(ready_tile_x_i);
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

  assign aw_take = aw_valid_o && aw_ready_i;
  assign start   = prep_valid_q && !active_q && (aw_state_q == AwIdle) && ctx_in_ready;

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
            aw_q.addr  <= rgba_base_i + (AXI_ADDR_W'(prep_num_q) << RgbaShift);
            aw_q.len   <= AXI_LEN_W'(RGBA_TILE_BEATS - 1);
            tile_num_q <= prep_num_q;
          end
        end
        AwRgba: begin
          if (aw_take) begin
            aw_state_q <= AwDepth;
            aw_q.addr  <= depth_base_i + (AXI_ADDR_W'(tile_num_q) << DepthShift);
            aw_q.len   <= AXI_LEN_W'(DEPTH_TILE_BEATS - 1);
          end
        end
        AwDepth: begin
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
  logic [BeatW-1:0] beat_q;
  logic issue;
  logic pipe_valid_q;
  logic [BeatW-1:0] pipe_beat_q;
  logic [WCountW-1:0] w_count;
  logic w_in_ready;

  assign issue = active_q && ((32'(w_count) + 32'(pipe_valid_q)) < WDepth);
  assign bank_read_o = issue && (32'(beat_q) < RGBA_TILE_BEATS);
  assign bank_addr_o = {ctx_q, RgbaBeatW'(beat_q)};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      ctx_q        <= '0;
      beat_q       <= '0;
      pipe_valid_q <= 1'b0;
      pipe_beat_q  <= '0;
    end else begin
      pipe_valid_q <= issue;
      if (issue) begin
        pipe_beat_q <= beat_q;
      end
      if (start) begin
        active_q <= 1'b1;
        ctx_q    <= prep_ctx_q;
        beat_q   <= '0;
      end else if (issue) begin
        if (32'(beat_q) == TileBeats - 1) begin
          active_q <= 1'b0;
        end
        beat_q <= beat_q + 1'b1;
      end
    end
  end

  // beat data; depths are gathered while the color beats go out
  logic [DEPTH_TILE_BEATS-1:0][TILE_DIM-1:0][DEPTH_W-1:0] depth_q;
  logic pipe_rgba;
  logic [DepthBeatW-1:0] depth_row;
  axi_wdata_t beat;

  assign pipe_rgba = 32'(pipe_beat_q) < RGBA_TILE_BEATS;
  assign depth_row = DepthBeatW'(pipe_beat_q - BeatW'(RGBA_TILE_BEATS));

  always_ff @(posedge clk_i) begin
    if (pipe_valid_q && pipe_rgba) begin
      for (int k = 0; k < NUM_LANES; k++) begin
        depth_q[pipe_beat_q[RgbaBeatW-1:LaneW]][{
          pipe_beat_q[LaneW-1:0], LaneW'(k)
        }] <= bank_rdata_i[k][PixelW+:DEPTH_W];
      end
    end
  end

  always_comb begin
    beat = '0;
    if (pipe_rgba) begin
      for (int k = 0; k < NUM_LANES; k++) begin
        beat.data[k*PixelW+:PixelW] = bank_rdata_i[k][PixelW-1:0];
      end
      beat.last = 32'(pipe_beat_q) == RGBA_TILE_BEATS - 1;
    end else begin
      beat.data = depth_q[depth_row];
      beat.last = 32'(pipe_beat_q) == TileBeats - 1;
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

  // context released after the tile's last beat
  logic [BeatW-1:0] w_beat_q;
  logic ctx_out_valid;
  logic [CTX_W-1:0] ctx_out;
  logic tile_sent;
  logic ctx_free_valid_q;
  logic [CTX_W-1:0] ctx_free_q;

  assign tile_sent = w_take && (32'(w_beat_q) == TileBeats - 1);

  ftb_fifo #(
      .Width(CTX_W),
      .Depth(CtxDepth)
  ) u_ctx_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (start),
      .in_ready_o (ctx_in_ready),
      .in_i       (prep_ctx_q),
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
      ctx_free_valid_q <= tile_sent;
      if (tile_sent) begin
        ctx_free_q <= ctx_out;
      end
    end
  end

  assign ctx_free_valid_o = ctx_free_valid_q;
  assign ctx_free_o = ctx_free_q;

  // responses, two per tile in issue order
  logic b_second_q;
  logic tile_done_q;
  logic write_error_q;

  assign b_ready_o = 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_second_q    <= 1'b0;
      tile_done_q   <= 1'b0;
      write_error_q <= 1'b0;
    end else begin
      if (b_valid_i) begin
        b_second_q <= !b_second_q;
      end
      tile_done_q   <= b_valid_i && b_second_q;
      write_error_q <= b_valid_i && (b_resp_i != AXI_RESP_OKAY);
    end
  end

  assign tile_done_o   = tile_done_q;
  assign write_error_o = write_error_q;

  // checks
  `FTB_ASSERT_HS(aw_hs, aw_valid_o, aw_ready_i, aw_o)
  `FTB_ASSERT_HS(w_hs, w_valid_o, w_ready_i, w_o)
  `FTB_ASSERT(w_room, pipe_valid_q |-> w_in_ready)
  `FTB_ASSERT(
      w_last_place,
      w_take |-> (w_o.last == ((32'(w_beat_q) == RGBA_TILE_BEATS - 1) || (32'(w_beat_q) == TileBeats - 1))))
  `FTB_ASSERT(tile_sent_ctx, tile_sent |-> ctx_out_valid)
  `FTB_ASSERT(aw_ahead_bound, !(aw_take && aw_ahead_q == '1))
  `FTB_ASSERT(w_after_aw, w_take |-> aw_ahead_q != '0)
  `FTB_ASSERT_KNOWN(aw_valid_known, aw_valid_o)
  `FTB_ASSERT_KNOWN(w_valid_known, w_valid_o)

endmodule
