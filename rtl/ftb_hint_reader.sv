`include "ftb_assert.svh"

module ftb_hint_reader
  import ftb_pkg::*;
  import ftb_hint_pkg::*;
#(
    parameter int unsigned LaneDepth = 4
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_cfg_t                             cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                   frame_start_i,
    output logic                                   ar_valid_o,
    input  logic                                   ar_ready_i,
    output axi_addr_t                              ar_o,
    input  logic                                   r_valid_i,
    output logic                                   r_ready_o,
    input  axi_rdata_t                             r_i,
    output logic       [NUM_LANES-1:0]             hint_valid_o,
    input  logic       [NUM_LANES-1:0]             hint_ready_i,
    output logic       [NUM_LANES-1:0][HINT_W-1:0] hint_o,
    output logic                                   read_error_o,
    output logic                                   idle_o
);

  localparam int unsigned StepW = TILES_W + 1;
  localparam int unsigned RegionMask = REGION_TILES - 1;
  localparam int unsigned RayRowW = $clog2(TILE_DIM);
  localparam int unsigned BundleW = $clog2(TILE_DIM / NUM_LANES);

  // region rates, the same unit as the ray generator's
  logic  rate_valid;
  logic  rate_pop;
  rate_e rate;
  logic  rate_idle;

  ftb_raygen_rate u_rate (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_i),
      .frame_start_i(frame_start_i && cfg_i.hint_read),
      .rate_valid_o (rate_valid),
      .rate_ready_i (rate_pop),
      .rate_o       (rate),
      .idle_o       (rate_idle)
  );

  // walk: regions in raster order, the work tiles of a region in raster order
  logic                     walking_q;
  logic       [TILES_W-1:0] region_x_q;
  logic       [TILES_W-1:0] region_y_q;
  logic       [TILES_W-1:0] open_x_q;
  logic       [TILES_W-1:0] open_y_q;
  logic       [  StepW-1:0] next_x;
  logic       [  StepW-1:0] next_y;
  logic       [  StepW-1:0] next_region_x;
  logic       [  StepW-1:0] next_region_y;
  logic                     column_ahead;
  logic                     row_ahead;
  logic                     tile_valid;
  logic                     tile_ready;
  logic                     tile_take;
  hint_tile_t               tile;

  assign next_x = StepW'(open_x_q) + (StepW'(1) << rate);
  assign next_y = StepW'(open_y_q) + (StepW'(1) << rate);
  assign next_region_x = StepW'(region_x_q) + StepW'(REGION_TILES);
  assign next_region_y = StepW'(region_y_q) + StepW'(REGION_TILES);
  assign column_ahead = ((next_x & StepW'(RegionMask)) != '0) && (next_x < StepW'(cfg_i.width_tiles));
  assign row_ahead = ((next_y & StepW'(RegionMask)) != '0) && (next_y < StepW'(cfg_i.height_tiles));

  assign tile_valid = walking_q && rate_valid;
  assign tile_take = tile_valid && tile_ready;
  assign rate_pop = tile_take && !column_ahead && !row_ahead;
  assign tile = '{tx: open_x_q, ty: open_y_q, rate: rate};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walking_q  <= 1'b0;
      region_x_q <= '0;
      region_y_q <= '0;
      open_x_q   <= '0;
      open_y_q   <= '0;
    end else if (frame_start_i) begin
      walking_q  <= cfg_i.hint_read && (cfg_i.width_tiles != '0) && (cfg_i.height_tiles != '0);
      region_x_q <= '0;
      region_y_q <= '0;
      open_x_q   <= '0;
      open_y_q   <= '0;
    end else if (tile_take) begin
      if (column_ahead) begin
        open_x_q <= TILES_W'(next_x);
      end else if (row_ahead) begin
        open_x_q <= region_x_q;
        open_y_q <= TILES_W'(next_y);
      end else if (next_region_x < StepW'(cfg_i.width_tiles)) begin
        region_x_q <= TILES_W'(next_region_x);
        open_x_q   <= TILES_W'(next_region_x);
        open_y_q   <= region_y_q;
      end else begin
        walking_q  <= next_region_y < StepW'(cfg_i.height_tiles);
        region_x_q <= '0;
        region_y_q <= TILES_W'(next_region_y);
        open_x_q   <= '0;
        open_y_q   <= TILES_W'(next_region_y);
      end
    end
  end

  // reads into the beat buffer
  logic                       job_valid;
  logic                       job_ready;
  hint_job_t                  job;
  logic                       buf_read;
  logic      [HINT_BUF_W-1:0] buf_read_addr;
  logic      [AXI_DATA_W-1:0] buf_read_data;
  logic                       fetch_idle;

  ftb_hint_reader_fetch u_fetch (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_i),
      .frame_start_i(frame_start_i),
      .tile_valid_i (tile_valid),
      .tile_ready_o (tile_ready),
      .tile_i       (tile),
      .ar_valid_o   (ar_valid_o),
      .ar_ready_i   (ar_ready_i),
      .ar_o         (ar_o),
      .r_valid_i    (r_valid_i),
      .r_ready_o    (r_ready_o),
      .r_i          (r_i),
      .job_valid_o  (job_valid),
      .job_ready_i  (job_ready),
      .job_o        (job),
      .read_i       (buf_read),
      .read_addr_i  (buf_read_addr),
      .read_data_o  (buf_read_data),
      .read_error_o (read_error_o),
      .idle_o       (fetch_idle)
  );

  // window minimum per home block
  logic       vrow_valid;
  logic       vrow_ready;
  hint_vrow_t vrow;
  logic       filter_idle;

  ftb_hint_reader_filter u_filter (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_i       (cfg_i),
      .job_valid_i (job_valid),
      .job_ready_o (job_ready),
      .job_i       (job),
      .read_o      (buf_read),
      .read_addr_o (buf_read_addr),
      .read_data_i (buf_read_data),
      .vrow_valid_o(vrow_valid),
      .vrow_ready_i(vrow_ready),
      .vrow_o      (vrow),
      .idle_o      (filter_idle)
  );

  // hand-over: each ray row of 16 rays in four bundles, lane k taking column 4g + k
  logic [  RayRowW-1:0] ray_row_q;
  logic [  BundleW-1:0] bundle_q;
  logic [NUM_LANES-1:0] lane_ready;
  logic [NUM_LANES-1:0] lane_empty;
  logic                 push;
  logic [  RayRowW-1:0] rows_per_vrow;

  assign push = vrow_valid && (lane_ready == '1);
  assign rows_per_vrow = RayRowW'((REGION_TILES >> vrow.rate) - 1);
  assign vrow_ready = push && (bundle_q == '1) && ((ray_row_q & rows_per_vrow) == rows_per_vrow);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ray_row_q <= '0;
      bundle_q  <= '0;
    end else if (push) begin
      bundle_q <= bundle_q + 1'b1;
      if (bundle_q == '1) begin
        ray_row_q <= ray_row_q + 1'b1;
      end
    end
  end

  for (genvar k = 0; k < NUM_LANES; k++) begin : g_lane
    logic [HINT_HOME_W-1:0] home_x;
    logic [$clog2(LaneDepth+1)-1:0] count;

    // home block column of the ray, (r (4g + k)) >> 2
    always_comb begin
      unique case (vrow.rate)
        RATE_4:  home_x = HINT_HOME_W'({bundle_q, 2'(k)});
        RATE_2:  home_x = HINT_HOME_W'({bundle_q, 1'(k >> 1)});
        default: home_x = HINT_HOME_W'(bundle_q);
      endcase
    end

    ftb_fifo #(
        .Width(HINT_W),
        .Depth(LaneDepth)
    ) u_lane (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (push),
        .in_ready_o (lane_ready[k]),
        .in_i       (vrow.hint[home_x]),
        .out_valid_o(hint_valid_o[k]),
        .out_ready_i(hint_ready_i[k]),
        .out_o      (hint_o[k]),
        .count_o    (count)
    );

    assign lane_empty[k] = count == '0;

    `FTB_ASSERT_HS(hint_stable, hint_valid_o[k], hint_ready_i[k], hint_o[k])
    `FTB_ASSERT_KNOWN(hint_valid_known, hint_valid_o[k])
  end

  assign idle_o = !walking_q && rate_idle && fetch_idle && filter_idle && (lane_empty == '1);

`ifndef FTB_NO_ASSERT
  // every work tile walked is handed over whole: 64 bundles, the last with its last home row
  logic [31:0] tiles_walked_q;
  logic [31:0] tiles_handed_q;
  logic tile_end;

  assign tile_end = push && (bundle_q == '1) && (ray_row_q == '1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tiles_walked_q <= '0;
      tiles_handed_q <= '0;
    end else if (frame_start_i) begin
      tiles_walked_q <= '0;
      tiles_handed_q <= '0;
    end else begin
      tiles_walked_q <= tiles_walked_q + 32'(tile_take);
      tiles_handed_q <= tiles_handed_q + 32'(tile_end);
    end
  end

  // work tiles from the walk to the hand-over, each with the responses of its ring's beats
  localparam int unsigned FlightDepth = 32;
  localparam int unsigned FlightW = $clog2(FlightDepth);

  hint_tile_t [FlightDepth-1:0] flight_tile_q;
  logic [FlightDepth-1:0] flight_error_q;
  logic [FlightW:0] flight_in_q;
  logic [FlightW:0] flight_recv_q;
  logic [FlightW:0] flight_out_q;
  hint_tile_t recv_tile;
  int recv_beats_q;
  int recv_ring;

  assign recv_tile = flight_tile_q[FlightW'(flight_recv_q)];
  assign recv_ring = hint_ring_span(
      recv_tile.tx, recv_tile.rate, cfg_i.width_tiles
  ) * hint_ring_span(
      recv_tile.ty, recv_tile.rate, cfg_i.height_tiles
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_in_q   <= '0;
      flight_recv_q <= '0;
      flight_out_q  <= '0;
      recv_beats_q  <= 0;
    end else begin
      flight_in_q  <= flight_in_q + (FlightW + 1)'(tile_take);
      flight_out_q <= flight_out_q + (FlightW + 1)'(tile_end);
      if (r_valid_i && r_ready_o) begin
        if (recv_beats_q + 1 == recv_ring) begin
          flight_recv_q <= flight_recv_q + 1'b1;
          recv_beats_q  <= 0;
        end else begin
          recv_beats_q <= recv_beats_q + 1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (tile_take) begin
      flight_tile_q[FlightW'(flight_in_q)]  <= tile;
      flight_error_q[FlightW'(flight_in_q)] <= 1'b0;
    end
    if (r_valid_i && r_ready_o && (r_i.resp != AXI_RESP_OKAY)) begin
      flight_error_q[FlightW'(flight_recv_q)] <= 1'b1;
    end
  end

  `FTB_ASSERT(tile_ends_with_last_row, vrow_ready |-> (vrow.last == (ray_row_q == '1)))
  `FTB_ASSERT(handed_after_walked, tiles_handed_q <= tiles_walked_q)
  `FTB_ASSERT(all_tiles_handed, idle_o |-> tiles_handed_q == tiles_walked_q)
  `FTB_ASSERT(nothing_unread, !cfg_i.hint_read |-> !ar_valid_o && !tile_valid)
  `FTB_ASSERT(start_idle, frame_start_i |-> idle_o)
  `FTB_ASSERT(flight_bound, (flight_in_q - flight_out_q) < (FlightW + 1)'(FlightDepth))
  `FTB_ASSERT(error_hints_zero,
              vrow_valid && flight_error_q[FlightW'(flight_out_q)] |-> vrow.hint == '0)
  `FTB_ASSERT(tile_inside,
              tile_take |-> (tile.tx < cfg_i.width_tiles) && (tile.ty < cfg_i.height_tiles))
  `FTB_ASSERT(tile_rate_legal, tile_take |-> tile.rate inside {RATE_1, RATE_2, RATE_4})
  `FTB_COVER(lanes_apart, hint_valid_o[0] != hint_valid_o[NUM_LANES-1])
  `FTB_COVER(lane_full, !lane_ready[0])
`endif

endmodule
