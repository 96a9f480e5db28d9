`include "ftb_assert.svh"

module ftb_raygen_rate
  import ftb_pkg::*;
  import ftb_raygen_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       frame_start_i,
    output logic       rate_valid_o,
    input  logic       rate_ready_i,
    output rate_e      rate_o,
    output logic       idle_o
);

  localparam int unsigned RegionShift = $clog2(REGION_TILES);
  localparam int unsigned RegionPixelShift = RegionShift + $clog2(TILE_DIM);
  localparam int unsigned GapW = GAZE_W + 1;
  localparam int unsigned DistW = GAZE_W;
  localparam int unsigned SquareW = 2 * DistW;
  localparam int unsigned D2W = SquareW + 1;
  localparam int unsigned RadiusSquareW = 2 * RADIUS_W;
  localparam int unsigned PieceSplit = 8;
  localparam int unsigned PieceW = DistW + PieceSplit;
  localparam int unsigned Latency = 6;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned CreditW = $clog2(QueueDepth + 1);
  localparam logic [PIXEL_W-1:0] RegionLast = PIXEL_W'((1 << RegionPixelShift) - 1);

  // frame constants: gaze, enable and the squared radii, settled three cycles after the start
  logic signed [       GAZE_W-1:0] gaze_x_q;
  logic signed [       GAZE_W-1:0] gaze_y_q;
  logic                            enable_q;
  logic        [     RADIUS_W-1:0] radius_q       [2];
  logic        [       PieceW-1:0] radius_piece_q [2] [2];
  logic        [RadiusSquareW-1:0] radius_square_q[2];

  always_ff @(posedge clk_i) begin
    gaze_x_q    <= $signed(cfg_i.gaze_x);
    gaze_y_q    <= $signed(cfg_i.gaze_y);
    enable_q    <= cfg_i.fov_enable;
    radius_q[0] <= cfg_i.radius1;
    radius_q[1] <= cfg_i.radius2;
    for (int n = 0; n < 2; n++) begin
      radius_piece_q[n][0] <= radius_q[n] * radius_q[n][PieceSplit-1:0];
      radius_piece_q[n][1] <= radius_q[n] * radius_q[n][RADIUS_W-1:PieceSplit];
      radius_square_q[n] <= RadiusSquareW'(radius_piece_q[n][0])
          + (RadiusSquareW'(radius_piece_q[n][1]) << PieceSplit);
    end
  end

  // regions in raster order, issued against the places of the rate queue
  logic               issue_active_q;
  logic [TILES_W-1:0] issue_x_q;
  logic [TILES_W-1:0] issue_y_q;
  logic [CreditW-1:0] credits_q;
  logic               issue;
  logic               pop;
  logic               last_column;
  logic               last_row;

  assign issue = issue_active_q && (credits_q < CreditW'(QueueDepth));
  assign pop = rate_valid_o && rate_ready_i;
  assign last_column = (TILES_W + 1)'(issue_x_q) + (TILES_W + 1)'(REGION_TILES) >= (TILES_W + 1)'(cfg_i.width_tiles);
  assign last_row = (TILES_W + 1)'(issue_y_q) + (TILES_W + 1)'(REGION_TILES) >= (TILES_W + 1)'(cfg_i.height_tiles);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_active_q <= 1'b0;
      issue_x_q      <= '0;
      issue_y_q      <= '0;
      credits_q      <= '0;
    end else begin
      if (frame_start_i) begin
        issue_active_q <= (cfg_i.width_tiles != '0) && (cfg_i.height_tiles != '0);
        issue_x_q      <= '0;
        issue_y_q      <= '0;
      end else if (issue) begin
        if (last_column) begin
          issue_x_q <= '0;
          if (last_row) begin
            issue_active_q <= 1'b0;
          end else begin
            issue_y_q <= issue_y_q + TILES_W'(REGION_TILES);
          end
        end else begin
          issue_x_q <= issue_x_q + TILES_W'(REGION_TILES);
        end
      end
      credits_q <= credits_q + CreditW'(issue) - CreditW'(pop);
    end
  end

  // gaps of the gaze before and after the region's rectangle on each axis
  logic        [Latency-1:0] valid_q;
  logic signed [   GapW-1:0] gap_before_q[2];
  logic signed [   GapW-1:0] gap_after_q [2];
  logic        [  DistW-1:0] dist_q      [2];
  logic        [ PieceW-1:0] piece_q     [2] [2];
  logic        [SquareW-1:0] square_q    [2];
  logic        [    D2W-1:0] d2_q;
  rate_e                     rate_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], issue};
    end
  end

  always_ff @(posedge clk_i) begin
    logic [PIXEL_W-1:0] first[2];
    logic [PIXEL_W-1:0] last[2];
    logic signed [GAZE_W-1:0] gaze[2];
    first[0] = PIXEL_W'({issue_x_q, $clog2(TILE_DIM)'(0)});
    first[1] = PIXEL_W'({issue_y_q, $clog2(TILE_DIM)'(0)});
    gaze[0]  = gaze_x_q;
    gaze[1]  = gaze_y_q;
    for (int a = 0; a < 2; a++) begin
      last[a] = first[a] | RegionLast;
      gap_before_q[a] <= GapW'($signed({1'b0, first[a]})) - GapW'(gaze[a]);
      gap_after_q[a]  <= GapW'(gaze[a]) - GapW'($signed({1'b0, last[a]}));
    end
  end

  // |gaze - clamp(gaze, first, last)|, which fits 16 bits since the image ends below 2^12
  always_ff @(posedge clk_i) begin
    for (int a = 0; a < 2; a++) begin
      if (gap_before_q[a] > 0) begin
        dist_q[a] <= DistW'(gap_before_q[a]);
      end else if (gap_after_q[a] > 0) begin
        dist_q[a] <= DistW'(gap_after_q[a]);
      end else begin
        dist_q[a] <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int a = 0; a < 2; a++) begin
      piece_q[a][0] <= dist_q[a] * dist_q[a][PieceSplit-1:0];
      piece_q[a][1] <= dist_q[a] * dist_q[a][DistW-1:PieceSplit];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int a = 0; a < 2; a++) begin
      square_q[a] <= SquareW'(piece_q[a][0]) + (SquareW'(piece_q[a][1]) << PieceSplit);
    end
  end

  always_ff @(posedge clk_i) begin
    d2_q <= D2W'(square_q[0]) + D2W'(square_q[1]);
  end

  always_ff @(posedge clk_i) begin
    if (!enable_q || (d2_q <= D2W'(radius_square_q[0]))) begin
      rate_q <= RATE_1;
    end else if (d2_q <= D2W'(radius_square_q[1])) begin
      rate_q <= RATE_2;
    end else begin
      rate_q <= RATE_4;
    end
  end

  // rates of the regions ahead of the walk
  logic                            queue_ready;
  logic [       $bits(rate_e)-1:0] queue_out;
  logic [$clog2(QueueDepth+1)-1:0] queue_count;

  ftb_fifo #(
      .Width($bits(rate_e)),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (valid_q[Latency-1]),
      .in_ready_o (queue_ready),
      .in_i       (rate_q),
      .out_valid_o(rate_valid_o),
      .out_ready_i(rate_ready_i),
      .out_o      (queue_out),
      .count_o    (queue_count)
  );

  assign rate_o = rate_e'(queue_out);
  assign idle_o = !issue_active_q && (credits_q == '0);

`ifndef FTB_NO_ASSERT
  `FTB_ASSERT(queue_has_room, valid_q[Latency-1] |-> queue_ready)
  `FTB_ASSERT(credits_bound, credits_q <= CreditW'(QueueDepth))
  `FTB_ASSERT(credits_cover_queue, CreditW'(queue_count) <= credits_q)
  `FTB_ASSERT(rate_legal, rate_valid_o |-> rate_o inside {RATE_1, RATE_2, RATE_4})
  `FTB_ASSERT(pop_valid, rate_ready_i |-> rate_valid_o)
  `FTB_ASSERT(start_idle, frame_start_i |-> idle_o)
  `FTB_ASSERT_KNOWN(rate_valid_known, rate_valid_o)
  `FTB_COVER(rate_2_region, valid_q[Latency-1] && (rate_q == RATE_2))
  `FTB_COVER(rate_4_region, valid_q[Latency-1] && (rate_q == RATE_4))
  `FTB_COVER(queue_full, queue_count == 3'(QueueDepth))
`endif

endmodule
