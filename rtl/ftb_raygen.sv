`include "ftb_assert.svh"

module ftb_raygen
  import ftb_pkg::*;
  import ftb_raygen_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_cfg_t                             cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  occ_box_t                               occ_box_i,
    input  logic                                   frame_start_i,
    input  logic                                   ctx_grant_valid_i,
    output logic                                   ctx_grant_ready_o,
    input  logic       [    CTX_W-1:0]             ctx_grant_i,
    output logic                                   tile_open_valid_o,
    output tile_open_t                             tile_open_o,
    output logic                                   ray_valid_o,
    input  logic                                   ray_ready_i,
    output ray_t       [NUM_LANES-1:0]             ray_o,
    input  logic       [NUM_LANES-1:0]             hint_valid_i,
    output logic       [NUM_LANES-1:0]             hint_ready_o,
    input  logic       [NUM_LANES-1:0][HINT_W-1:0] hint_i,
    output logic       [     LANE_W:0]             perf_hinted_o,
    output logic       [   SKIP_W-1:0]             perf_hint_skipped_o
);

  // the round trip of a credit, issue to handover, passes 64 cycles with the start stage, and the
  // register files hold 128 words whether 64 or 128 are used
  localparam int unsigned BufferDepth = 128;
  localparam int unsigned CreditW = $clog2(BufferDepth + 1);
  localparam int unsigned BundlesPerTile = TILE_PIXELS / NUM_LANES;
  localparam int unsigned BundleW = $clog2(BundlesPerTile);
  localparam int unsigned TileQueueDepth = 2;
  localparam int unsigned MetaW = CTX_W + BundleW + NUM_LANES;

  // rate of each region, computed ahead of the walk
  logic  rate_valid;
  logic  rate_pop;
  rate_e rate;
  logic  rate_idle;

  ftb_raygen_rate u_rate (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_i),
      .frame_start_i(frame_start_i),
      .rate_valid_o (rate_valid),
      .rate_ready_i (rate_pop),
      .rate_o       (rate),
      .idle_o       (rate_idle)
  );

  // walk of regions and of the work tiles inside each, one work tile a grant
  localparam int unsigned StepW = TILES_W + 1;
  localparam int unsigned RegionMask = REGION_TILES - 1;

  logic                                      opening_q;
  logic       [                 TILES_W-1:0] region_x_q;
  logic       [                 TILES_W-1:0] region_y_q;
  logic       [                 TILES_W-1:0] open_x_q;
  logic       [                 TILES_W-1:0] open_y_q;
  logic                                      grant;
  logic       [                   StepW-1:0] step;
  logic       [                   StepW-1:0] next_x;
  logic       [                   StepW-1:0] next_y;
  logic       [                   StepW-1:0] next_region_x;
  logic       [                   StepW-1:0] next_region_y;
  logic                                      column_ahead;
  logic                                      row_ahead;
  logic                                      region_column_ahead;
  logic                                      region_row_ahead;
  logic       [                 TILES_W-1:0] cols_left;
  logic       [                 TILES_W-1:0] rows_left;
  logic                                      tile_queue_ready;
  logic                                      tile_valid;
  logic                                      tile_pop;
  work_tile_t                                granted;
  logic                                      tile_open_valid_q;
  tile_open_t                                tile_open_q;
  work_tile_t                                tile;
  logic       [$clog2(TileQueueDepth+1)-1:0] tile_count;

  assign grant = ctx_grant_valid_i && ctx_grant_ready_o;
  assign step = StepW'(1) << rate;
  assign next_x = StepW'(open_x_q) + step;
  assign next_y = StepW'(open_y_q) + step;
  assign next_region_x = StepW'(region_x_q) + StepW'(REGION_TILES);
  assign next_region_y = StepW'(region_y_q) + StepW'(REGION_TILES);
  assign column_ahead = ((next_x & StepW'(RegionMask)) != '0) && (next_x < StepW'(cfg_i.width_tiles));
  assign row_ahead = ((next_y & StepW'(RegionMask)) != '0) && (next_y < StepW'(cfg_i.height_tiles));
  assign region_column_ahead = next_region_x < StepW'(cfg_i.width_tiles);
  assign region_row_ahead = next_region_y < StepW'(cfg_i.height_tiles);
  assign rate_pop = grant && !column_ahead && !row_ahead;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      opening_q  <= 1'b0;
      region_x_q <= '0;
      region_y_q <= '0;
      open_x_q   <= '0;
      open_y_q   <= '0;
    end else if (frame_start_i) begin
      opening_q  <= (cfg_i.width_tiles != '0) && (cfg_i.height_tiles != '0);
      region_x_q <= '0;
      region_y_q <= '0;
      open_x_q   <= '0;
      open_y_q   <= '0;
    end else if (grant) begin
      if (column_ahead) begin
        open_x_q <= TILES_W'(next_x);
      end else if (row_ahead) begin
        open_x_q <= region_x_q;
        open_y_q <= TILES_W'(next_y);
      end else if (region_column_ahead) begin
        region_x_q <= TILES_W'(next_region_x);
        open_x_q   <= TILES_W'(next_region_x);
        open_y_q   <= region_y_q;
      end else begin
        region_x_q <= '0;
        region_y_q <= TILES_W'(next_region_y);
        open_x_q   <= '0;
        open_y_q   <= TILES_W'(next_region_y);
        opening_q  <= region_row_ahead;
      end
    end
  end

  assign ctx_grant_ready_o = opening_q && rate_valid && tile_queue_ready;

  // the grant goes on to the writeback a cycle later, so no port drives a port; its first
  // pixel is dozens of cycles behind
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tile_open_valid_q <= 1'b0;
    end else begin
      tile_open_valid_q <= grant;
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant) begin
      tile_open_q.ctx    <= ctx_grant_i;
      tile_open_q.tile_x <= open_x_q;
      tile_open_q.tile_y <= open_y_q;
      tile_open_q.rate   <= rate;
    end
  end

  assign tile_open_valid_o = tile_open_valid_q;
  assign tile_open_o       = tile_open_q;

  // output tiles of the work tile inside the image, at most four per axis
  assign cols_left         = cfg_i.width_tiles - open_x_q;
  assign rows_left         = cfg_i.height_tiles - open_y_q;

  always_comb begin
    granted.ctx = ctx_grant_i;
    granted.tile_x = open_x_q;
    granted.tile_y = open_y_q;
    granted.rate = rate;
    granted.cols   = (cols_left > TILES_W'(REGION_TILES)) ? SPAN_W'(REGION_TILES) : SPAN_W'(cols_left);
    granted.rows   = (rows_left > TILES_W'(REGION_TILES)) ? SPAN_W'(REGION_TILES) : SPAN_W'(rows_left);
  end

  // granted tiles waiting for issue, the next one taken while the current one issues
  ftb_fifo #(
      .Width($bits(work_tile_t)),
      .Depth(TileQueueDepth)
  ) u_tile_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (grant),
      .in_ready_o (tile_queue_ready),
      .in_i       (granted),
      .out_valid_o(tile_valid),
      .out_ready_i(tile_pop),
      .out_o      (tile),
      .count_o    (tile_count)
  );

  // issue against output buffer credits
  logic [CreditW-1:0] credits_q;
  logic [BundleW-1:0] bundle_q;
  logic               issue;
  logic               ray_pop;

  assign issue    = tile_valid && (credits_q < CreditW'(BufferDepth));
  assign tile_pop = issue && (bundle_q == BundleW'(BundlesPerTile - 1));
  assign ray_pop  = ray_valid_o && ray_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q <= '0;
      bundle_q  <= '0;
    end else begin
      credits_q <= credits_q + CreditW'(issue) - CreditW'(ray_pop);
      if (issue) begin
        bundle_q <= bundle_q + 1'b1;
      end
    end
  end

  // issue register: the block centers of the bundle and the blocks outside the image
  logic                                      issue_valid_q;
  logic [       CTX_W-1:0]                   issue_ctx_q;
  logic [     BundleW-1:0]                   issue_bundle_q;
  logic [   NUM_LANES-1:0][HALF_PIXEL_W-1:0] issue_center_x_q;
  logic [HALF_PIXEL_W-1:0]                   issue_center_y_q;
  logic [   NUM_LANES-1:0]                   issue_outside_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q <= 1'b0;
    end else begin
      issue_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      logic [3:0] block_y;
      logic       outside_y;
      block_y   = bundle_q[BundleW-1:2];
      outside_y = SPAN_W'(block_tile(block_y[3:2], tile.rate)) >= tile.rows;
      issue_ctx_q      <= tile.ctx;
      issue_bundle_q   <= bundle_q;
      issue_center_y_q <= block_center(tile.tile_y, block_y, tile.rate);
      for (int k = 0; k < NUM_LANES; k++) begin
        logic [3:0] block_x;
        logic       outside_x;
        block_x   = {bundle_q[1:0], 2'(k)};
        outside_x = SPAN_W'(block_tile(block_x[3:2], tile.rate)) >= tile.cols;
        issue_center_x_q[k] <= block_center(tile.tile_x, block_x, tile.rate);
        issue_outside_q[k]  <= outside_x || outside_y;
      end
    end
  end

  // frame constants of the slab test, box_lo = 2^15 blo and box_hi = 2^15 (bhi + 1)
  localparam int unsigned CellShift = 15;
  localparam int unsigned BoundW = BOX_W + CellShift + 2;

  logic [2:0][   ORG_W-1:0] lo_org_q;
  logic [2:0][EXTENT_W-1:0] extent_q;
  logic [2:0]               org_inside_q;
  logic                     box_empty_q;

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < 3; i++) begin
      logic signed [BoundW-1:0] box_lo;
      logic signed [BoundW-1:0] box_hi;
      logic signed [ ORG_W-1:0] org;
      box_lo = BoundW'({occ_box_i.lo[i], CellShift'(0)});
      box_hi = BoundW'({EXTENT_W'(occ_box_i.hi[i]) + 1'b1, CellShift'(0)});
      org = ORG_W'($signed(cfg_i.trans[i]));
      lo_org_q[i] <= ORG_W'(ORG_W'(box_lo) - org);
      extent_q[i] <= EXTENT_W'(occ_box_i.hi[i]) + 1'b1 - EXTENT_W'(occ_box_i.lo[i]);
      org_inside_q[i] <= (org >= ORG_W'(box_lo)) && (org < ORG_W'(box_hi));
    end
    box_empty_q <= occ_box_i.empty;
  end

  // shared row terms and the lanes
  logic        [          2:0][TERM_W-1:0]            row_term;
  logic        [          2:0][ FIX_W-1:0]            rot_col_x;
  logic        [          2:0][       1:0][FIX_W-1:0] rot_col_yz;
  logic        [NUM_LANES-1:0][       2:0][FIX_W-1:0] lane_dir;
  lane_inv_t   [NUM_LANES-1:0]                        lane_inv;
  lane_range_t [NUM_LANES-1:0]                        lane_range;

  always_comb begin
    for (int i = 0; i < 3; i++) begin
      rot_col_x[i]     = cfg_i.rot[i][0];
      rot_col_yz[i][0] = cfg_i.rot[i][1];
      rot_col_yz[i][1] = cfg_i.rot[i][2];
    end
  end

  ftb_raygen_row u_row (
      .clk_i     (clk_i),
      .coord_y_i (issue_center_y_q),
      .cy_i      (cfg_i.cy),
      .inv_fy_i  (cfg_i.inv_fy),
      .rot_yz_i  (rot_col_yz),
      .row_term_o(row_term)
  );

  for (genvar k = 0; k < NUM_LANES; k++) begin : g_lane
    ftb_raygen_lane u_lane (
        .clk_i       (clk_i),
        .coord_x_i   (issue_center_x_q[k]),
        .cx_i        (cfg_i.cx),
        .inv_fx_i    (cfg_i.inv_fx),
        .rot_col_i   (rot_col_x),
        .row_term_i  (row_term),
        .lo_org_i    (lo_org_q),
        .extent_i    (extent_q),
        .org_inside_i(org_inside_q),
        .box_empty_i (box_empty_q),
        .dir_o       (lane_dir[k]),
        .inv_o       (lane_inv[k]),
        .range_o     (lane_range[k])
    );
  end

  // bundle tags alongside the lanes
  logic          [RAY_LATENCY-1:0] stage_valid_q;
  logic          [      MetaW-1:0] done_meta;
  logic                            dir_valid;
  logic                            inv_valid;
  logic                            done_valid;
  bundle_range_t                   done_bundle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[RAY_LATENCY-2:0], issue_valid_q};
    end
  end

  ftb_raygen_delay #(
      .Width(MetaW),
      .Depth(RAY_LATENCY)
  ) u_meta_delay (
      .clk_i(clk_i),
      .in_i ({issue_ctx_q, issue_bundle_q, issue_outside_q}),
      .out_o(done_meta)
  );

  assign dir_valid           = stage_valid_q[DIR_LATENCY-1];
  assign inv_valid           = stage_valid_q[INV_LATENCY-1];
  assign done_valid          = stage_valid_q[RAY_LATENCY-1];
  assign done_bundle.ctx     = done_meta[MetaW-1:BundleW+NUM_LANES];
  assign done_bundle.row     = done_meta[BundleW+NUM_LANES-1:NUM_LANES+2];
  assign done_bundle.group   = done_meta[NUM_LANES+1:NUM_LANES];
  assign done_bundle.outside = done_meta[NUM_LANES-1:0];

  // an outside ray, flagged in the low bits of the tag, takes the range of a miss
  always_comb begin
    for (int k = 0; k < NUM_LANES; k++) begin
      done_bundle.lane[k] = done_meta[k] ? '0 : lane_range[k];
    end
  end

  // output buffer in three arrays, each written at the stage where its fields are final, so the
  // direction and reciprocals are not carried to the end of the pipeline; an entry is never
  // rewritten before it is read, since issue stays within the credits. The ranges are read ahead
  // into the start stage, the directions and reciprocals when the bundle leaves it.
  localparam int unsigned PtrW = $clog2(BufferDepth);
  localparam int unsigned DirW = NUM_LANES * 3 * FIX_W;
  localparam int unsigned InvW = NUM_LANES * $bits(lane_inv_t);
  localparam int unsigned RangeW = $bits(bundle_range_t);

  logic          [     PtrW-1:0]                 dir_ptr_q;
  logic          [     PtrW-1:0]                 inv_ptr_q;
  logic          [     PtrW-1:0]                 done_ptr_q;
  logic          [     PtrW-1:0]                 range_ptr_q;
  logic          [     PtrW-1:0]                 read_ptr_q;
  logic          [  CreditW-1:0]                 stored_q;
  logic                                          range_valid_q;
  logic                                          range_read;
  logic                                          read_valid_q;
  logic                                          out_valid_q;
  logic                                          buffer_read;
  logic                                          out_load;
  logic          [     DirW-1:0]                 buffer_dir;
  logic          [     InvW-1:0]                 buffer_inv;
  logic          [   RangeW-1:0]                 buffer_range;
  logic          [     DirW-1:0]                 out_dir_q;
  logic          [     InvW-1:0]                 out_inv_q;
  bundle_start_t                                 out_start_q;
  lane_inv_t     [NUM_LANES-1:0]                 out_lane_inv;
  logic          [NUM_LANES-1:0][2:0][FIX_W-1:0] out_lane_dir;

  // join and start stage, filled behind the range read
  logic                                          join_valid_q;
  logic                                          join_load;
  logic                                          advance;
  bundle_range_t                                 join_q;
  logic                                          start_ready;
  logic                                          start_fifo_valid;
  bundle_start_t                                 start_fifo_out;
  bundle_start_t                                 start_read_q;

  // the arrays hold their read data until the next register takes it, and the output register
  // keeps the macro's clock-to-output time off the ray port
  assign join_load   = range_valid_q && (!join_valid_q || advance);
  assign range_read  = (stored_q != '0) && (!range_valid_q || join_load);
  assign out_load    = read_valid_q && (!out_valid_q || ray_ready_i);
  assign buffer_read = start_fifo_valid && (!read_valid_q || out_load);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dir_ptr_q     <= '0;
      inv_ptr_q     <= '0;
      done_ptr_q    <= '0;
      range_ptr_q   <= '0;
      read_ptr_q    <= '0;
      stored_q      <= '0;
      range_valid_q <= 1'b0;
      join_valid_q  <= 1'b0;
      read_valid_q  <= 1'b0;
      out_valid_q   <= 1'b0;
    end else begin
      if (dir_valid) begin
        dir_ptr_q <= dir_ptr_q + 1'b1;
      end
      if (inv_valid) begin
        inv_ptr_q <= inv_ptr_q + 1'b1;
      end
      if (done_valid) begin
        done_ptr_q <= done_ptr_q + 1'b1;
      end
      if (range_read) begin
        range_ptr_q <= range_ptr_q + 1'b1;
      end
      if (buffer_read) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      stored_q <= stored_q + CreditW'(done_valid) - CreditW'(range_read);
      if (range_read) begin
        range_valid_q <= 1'b1;
      end else if (join_load) begin
        range_valid_q <= 1'b0;
      end
      if (join_load) begin
        join_valid_q <= 1'b1;
      end else if (advance) begin
        join_valid_q <= 1'b0;
      end
      if (buffer_read) begin
        read_valid_q <= 1'b1;
      end else if (out_load) begin
        read_valid_q <= 1'b0;
      end
      if (out_load) begin
        out_valid_q <= 1'b1;
      end else if (ray_ready_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  ftb_ram_1r1w #(
      .Depth(BufferDepth),
      .Width(DirW)
  ) u_dir_buffer (
      .clk_i  (clk_i),
      .re_i   (buffer_read),
      .raddr_i(read_ptr_q),
      .rdata_o(buffer_dir),
      .we_i   (dir_valid),
      .waddr_i(dir_ptr_q),
      .wdata_i(lane_dir)
  );

  ftb_ram_1r1w #(
      .Depth(BufferDepth),
      .Width(InvW)
  ) u_inv_buffer (
      .clk_i  (clk_i),
      .re_i   (buffer_read),
      .raddr_i(read_ptr_q),
      .rdata_o(buffer_inv),
      .we_i   (inv_valid),
      .waddr_i(inv_ptr_q),
      .wdata_i(lane_inv)
  );

  ftb_ram_1r1w #(
      .Depth(BufferDepth),
      .Width(RangeW)
  ) u_range_buffer (
      .clk_i  (clk_i),
      .re_i   (range_read),
      .raddr_i(range_ptr_q),
      .rdata_o(buffer_range),
      .we_i   (done_valid),
      .waddr_i(done_ptr_q),
      .wdata_i(done_bundle)
  );

  always_ff @(posedge clk_i) begin
    if (join_load) begin
      join_q <= buffer_range;
    end
  end

  // the frame's reciprocal of DT', formed at the start in the cycles before the first ray
  logic                  recip_ready;
  logic [       FIX_W:0] recip;
  logic [     FIX_W-1:0] step_q;
  logic [     FIX_W-1:0] margin_q;
  logic [PROP_P_MAX-1:0] interval_mask_q;

  ftb_raygen_recip_step u_recip_step (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(frame_start_i),
      .step_i (cfg_i.dt),
      .ready_o(recip_ready),
      .recip_o(recip)
  );

  always_ff @(posedge clk_i) begin
    step_q <= (cfg_i.dt == '0) ? FIX_W'(1) : cfg_i.dt;
    margin_q <= cfg_i.margin;
    interval_mask_q <= cfg_i.proposal ? PROP_P_MAX'((1 << cfg_i.prop_p) - 1) : '0;
  end

  // hints, two per lane held, taken by every ray of the lane in order; a ray that needs none and
  // finds none held owes one, and the lane drops its next hints until the debt is paid
  localparam int unsigned HintDepth = 2;
  localparam int unsigned HintCountW = $clog2(HintDepth + 1);
  localparam int unsigned DebtW = 2 * TILES_W + BundleW;

  logic [NUM_LANES-1:0]                 need;
  logic [NUM_LANES-1:0]                 held;
  logic [NUM_LANES-1:0]                 hint_pop;
  logic [NUM_LANES-1:0]                 hint_take;
  logic [NUM_LANES-1:0]                 hint_owe;
  logic [NUM_LANES-1:0]                 hint_drop;
  logic [NUM_LANES-1:0]                 hint_push;
  logic [NUM_LANES-1:0][HintCountW-1:0] hint_count_q;
  logic [NUM_LANES-1:0]                 hint_read_ptr_q;
  logic [NUM_LANES-1:0]                 hint_write_ptr_q;
  logic [NUM_LANES-1:0][    HINT_W-1:0] hint_mem_q       [HintDepth];
  logic [NUM_LANES-1:0][     DebtW-1:0] debt_q;
  logic [NUM_LANES-1:0][    HINT_W-1:0] lane_hint;
  logic                                 hints_ready;
  logic                                 reading_q;

  // the read flag is copied so that the debt and hint counters start from flops, and it settles a
  // cycle after the start, long before the first ray reaches the join
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reading_q <= 1'b0;
    end else begin
      reading_q <= cfg_i.hint_read;
    end
  end

  always_comb begin
    for (int k = 0; k < NUM_LANES; k++) begin
      need[k] = reading_q && join_q.lane[k].hit;
      held[k] = hint_count_q[k] != '0;
      hint_ready_o[k] = reading_q
          && ((debt_q[k] != '0) || (hint_count_q[k] < HintCountW'(HintDepth)));
      hint_pop[k] = hint_valid_i[k] && hint_ready_o[k];
      hint_take[k] = advance && reading_q && held[k];
      hint_owe[k] = advance && reading_q && !held[k];
      hint_drop[k] = hint_pop[k] && ((debt_q[k] != '0) || hint_owe[k]);
      hint_push[k] = hint_pop[k] && !hint_drop[k];
      lane_hint[k] = need[k] ? hint_mem_q[hint_read_ptr_q[k]][k] : '0;
    end
  end

  assign hints_ready = !reading_q || (recip_ready && ((need & ~held) == '0));
  assign advance = join_valid_q && start_ready && hints_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hint_count_q     <= '0;
      hint_read_ptr_q  <= '0;
      hint_write_ptr_q <= '0;
      debt_q           <= '0;
    end else begin
      for (int k = 0; k < NUM_LANES; k++) begin
        hint_count_q[k] <= hint_count_q[k] + HintCountW'(hint_push[k]) - HintCountW'(hint_take[k]);
        debt_q[k] <= debt_q[k] + DebtW'(hint_owe[k]) - DebtW'(hint_drop[k]);
        if (hint_take[k]) begin
          hint_read_ptr_q[k] <= !hint_read_ptr_q[k];
        end
        if (hint_push[k]) begin
          hint_write_ptr_q[k] <= !hint_write_ptr_q[k];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < NUM_LANES; k++) begin
      if (hint_push[k]) begin
        hint_mem_q[hint_write_ptr_q[k]][k] <= hint_i[k];
      end
    end
  end

  // start of each lane's ray at grid point k0 of its hint
  logic [NUM_LANES-1:0]            start_hit;
  logic [NUM_LANES-1:0][FIX_W-1:0] start_t;
  logic [NUM_LANES-1:0][FIX_W-1:0] start_far;
  logic [NUM_LANES-1:0][FIX_W-1:0] start_skip;

  for (genvar k = 0; k < NUM_LANES; k++) begin : g_start
    ftb_raygen_start u_start (
        .clk_i          (clk_i),
        .hint_i         (lane_hint[k]),
        .hit_i          (join_q.lane[k].hit),
        .t_near_i       (join_q.lane[k].t_near),
        .t_far_i        (join_q.lane[k].t_far),
        .margin_i       (margin_q),
        .recip_i        (recip),
        .step_i         (step_q),
        .interval_mask_i(interval_mask_q),
        .hit_o          (start_hit[k]),
        .t_start_o      (start_t[k]),
        .t_far_o        (start_far[k]),
        .skip_o         (start_skip[k])
    );
  end

  // bundle tags alongside, then the bundle's count of hinted rays and sum of k0
  localparam int unsigned TagW = CTX_W + 4 + 2 + NUM_LANES;
  localparam int unsigned StartDepth = 16;
  localparam int unsigned StartCountW = $clog2(StartDepth + 1);

  logic          [START_LATENCY-1:0] start_valid_q;
  logic          [         TagW-1:0] start_tag;
  logic                              started_valid_q;
  bundle_start_t                     started_q;
  logic          [  StartCountW-1:0] start_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_valid_q   <= '0;
      started_valid_q <= 1'b0;
      start_count_q   <= '0;
    end else begin
      start_valid_q   <= {start_valid_q[START_LATENCY-2:0], advance};
      started_valid_q <= start_valid_q[START_LATENCY-1];
      start_count_q   <= start_count_q + StartCountW'(advance) - StartCountW'(buffer_read);
    end
  end

  ftb_raygen_delay #(
      .Width(TagW),
      .Depth(START_LATENCY)
  ) u_tag_delay (
      .clk_i(clk_i),
      .in_i ({join_q.ctx, join_q.row, join_q.group, join_q.outside}),
      .out_o(start_tag)
  );

  always_ff @(posedge clk_i) begin
    logic [  LANE_W:0] hinted;
    logic [SKIP_W-1:0] skipped;
    hinted  = '0;
    skipped = '0;
    for (int k = 0; k < NUM_LANES; k++) begin
      started_q.lane[k].hit    <= start_hit[k];
      started_q.lane[k].t_near <= start_t[k];
      started_q.lane[k].t_far  <= start_far[k];
      hinted  = hinted + (LANE_W + 1)'(start_skip[k] != '0);
      skipped = skipped + SKIP_W'(start_skip[k]);
    end
    {started_q.ctx, started_q.row, started_q.group, started_q.outside} <= start_tag;
    started_q.hinted <= hinted;
    started_q.skipped <= skipped;
  end

  // bundles wait here for their directions and reciprocals, admitted against its places
  assign start_ready = start_count_q < StartCountW'(StartDepth);

  ftb_fifo #(
      .Width($bits(bundle_start_t)),
      .Depth(StartDepth)
  ) u_start_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (started_valid_q),
      .in_ready_o (),
      .in_i       (started_q),
      .out_valid_o(start_fifo_valid),
      .out_ready_i(buffer_read),
      .out_o      (start_fifo_out),
      .count_o    ()
  );

  always_ff @(posedge clk_i) begin
    if (buffer_read) begin
      start_read_q <= start_fifo_out;
    end
    if (out_load) begin
      out_dir_q   <= buffer_dir;
      out_inv_q   <= buffer_inv;
      out_start_q <= start_read_q;
    end
  end

  assign ray_valid_o         = out_valid_q;
  assign out_lane_inv        = out_inv_q;
  assign out_lane_dir        = out_dir_q;

  // hinted rays counted as they are handed over
  assign perf_hinted_o       = ray_pop ? out_start_q.hinted : '0;
  assign perf_hint_skipped_o = ray_pop ? out_start_q.skipped : '0;

  // the frame's origin, held in a register of its own so that no input reaches the ray port
  logic [2:0][FIX_W-1:0] org_q;

  always_ff @(posedge clk_i) begin
    org_q <= cfg_i.trans;
  end

  // the geometry of a miss reads as zeros
  always_comb begin
    for (int k = 0; k < NUM_LANES; k++) begin
      ray_o[k].ctx           = out_start_q.ctx;
      ray_o[k].pix           = {out_start_q.row, out_start_q.group, 2'(k)};
      ray_o[k].outside       = out_start_q.outside[k];
      ray_o[k].hit           = out_start_q.lane[k].hit;
      ray_o[k].t_near        = out_start_q.lane[k].t_near;
      ray_o[k].geom.org      = out_start_q.lane[k].hit ? org_q : '0;
      ray_o[k].geom.dir      = out_start_q.lane[k].hit ? out_lane_dir[k] : '0;
      ray_o[k].geom.inv      = out_start_q.lane[k].hit ? out_lane_inv[k].inv : '0;
      ray_o[k].geom.parallel = out_start_q.lane[k].hit ? out_lane_inv[k].parallel : '0;
      ray_o[k].geom.t_far    = out_start_q.lane[k].t_far;
    end
  end

`ifndef FTB_NO_ASSERT
  // live contexts, their work tiles and ray counts, and the emitted bundle order
  localparam int unsigned RayCountW = PIX_W + 1;

  logic  [NUM_CTX-1:0]                granted_q;
  logic  [NUM_CTX-1:0][  TILES_W-1:0] granted_x_q;
  logic  [NUM_CTX-1:0][  TILES_W-1:0] granted_y_q;
  rate_e [NUM_CTX-1:0]                granted_rate_q;
  logic  [NUM_CTX-1:0][RayCountW-1:0] ray_count_q;
  logic  [BundleW-1:0]                out_bundle_q;
  logic                               tile_done;

  assign tile_done = ray_pop && (ray_o[0].pix[PIX_W-1:2] == BundleW'(BundlesPerTile - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      granted_q      <= '0;
      granted_x_q    <= '0;
      granted_y_q    <= '0;
      granted_rate_q <= '{default: RATE_1};
      ray_count_q    <= '0;
      out_bundle_q   <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (grant && (ctx_grant_i == CTX_W'(c))) begin
          granted_q[c]      <= 1'b1;
          granted_x_q[c]    <= granted.tile_x;
          granted_y_q[c]    <= granted.tile_y;
          granted_rate_q[c] <= granted.rate;
        end else if (tile_done && (ray_o[0].ctx == CTX_W'(c))) begin
          granted_q[c] <= 1'b0;
        end
        if (tile_done && (ray_o[0].ctx == CTX_W'(c))) begin
          ray_count_q[c] <= '0;
        end else if (ray_pop && (ray_o[0].ctx == CTX_W'(c))) begin
          ray_count_q[c] <= ray_count_q[c] + RayCountW'(NUM_LANES);
        end
      end
      if (ray_pop) begin
        out_bundle_q <= out_bundle_q + 1'b1;
      end
    end
  end

  // a work tile is granted inside the image, on a multiple of its rate, and its 256 rays
  // leave in block order before its context is granted again
  `FTB_ASSERT(
      work_tile_inside,
      grant |-> (granted.tile_x < cfg_i.width_tiles) && (granted.tile_y < cfg_i.height_tiles))
  `FTB_ASSERT(
      work_tile_aligned,
      grant |-> ((granted.tile_x | granted.tile_y) & ((TILES_W'(1) << granted.rate) - 1'b1)) == '0)
  `FTB_ASSERT(work_tile_rate, grant |-> granted.rate inside {RATE_1, RATE_2, RATE_4})
  `FTB_ASSERT(tile_rays_start, grant |-> ray_count_q[ctx_grant_i] == '0)
  `FTB_ASSERT(tile_rays_in_order,
              ray_valid_o |-> RayCountW'(ray_o[0].pix) == ray_count_q[ray_o[0].ctx])
  `FTB_ASSERT(tile_rays_all,
              tile_done |-> ray_count_q[ray_o[0].ctx] == RayCountW'(TILE_PIXELS - NUM_LANES))
  `FTB_ASSERT(walk_idle_at_start, frame_start_i |-> !opening_q && rate_idle && (tile_count == '0))

  `FTB_ASSERT_HS(ray_stable, ray_valid_o, ray_ready_i, ray_o)
  `FTB_ASSERT_HS(ctx_grant_stable, ctx_grant_valid_i, ctx_grant_ready_o, ctx_grant_i)
  `FTB_ASSERT(ctx_grant_ready_held, ctx_grant_ready_o && !ctx_grant_valid_i |=> ctx_grant_ready_o)
  `FTB_ASSERT(ctx_grant_fresh, grant |-> !granted_q[ctx_grant_i])
  `FTB_ASSERT(issue_after_grant, issue |-> granted_q[tile.ctx])
  `FTB_ASSERT(ray_after_grant, ray_valid_o |-> granted_q[ray_o[0].ctx])
  `FTB_ASSERT(ray_bundle_order, ray_valid_o |-> (ray_o[0].pix[PIX_W-1:2] == out_bundle_q))
  // the lanes read their own copies of the frame constants, which settle two cycles after the start
  `FTB_ASSERT(constants_settled, frame_start_i |=> !issue_valid_q [* 2])
  `FTB_ASSERT(credits_bound, credits_q <= CreditW'(BufferDepth))
  `FTB_ASSERT(
      buffer_within_credits,
      CreditW'(stored_q + CreditW'(range_valid_q) + CreditW'(join_valid_q) + CreditW'(start_count_q) + CreditW'(read_valid_q) + CreditW'(out_valid_q)) <= credits_q)
  `FTB_ASSERT(start_within_places, start_count_q <= StartCountW'(StartDepth))
  `FTB_ASSERT(
      start_queue_within_places,
      StartCountW'(START_LATENCY + 1) + StartCountW'(u_start_queue.count_o) >= start_count_q)
  `FTB_ASSERT(start_queue_never_full, started_valid_q |-> u_start_queue.in_ready_o)

  // hints: taken only while reading, in order, each ray of a lane taking exactly one, never a held
  // hint beside a debt, and no debt past the lane's rays of the frame; a frame starts with none
  // held or owed, since the frame ends only once the hints are all handed over
  localparam int unsigned LaneRaysW = DebtW + 1;

  logic [NUM_LANES-1:0][LaneRaysW-1:0] lane_rays_q;
  logic [NUM_LANES-1:0][LaneRaysW-1:0] lane_hints_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_rays_q  <= '0;
      lane_hints_q <= '0;
    end else if (frame_start_i) begin
      lane_rays_q  <= '0;
      lane_hints_q <= '0;
    end else begin
      for (int k = 0; k < NUM_LANES; k++) begin
        lane_rays_q[k]  <= lane_rays_q[k] + LaneRaysW'(hint_take[k] || hint_owe[k]);
        lane_hints_q[k] <= lane_hints_q[k] + LaneRaysW'(hint_pop[k]);
      end
    end
  end

  `FTB_ASSERT(recip_before_first_ray, join_valid_q && cfg_i.hint_read |-> recip_ready)
  // R of the frame's own DT whenever a bundle is at the join, so that the start checks, which
  // hold only for an exact R, cannot be turned off by a stale or wrong one
  longint frame_step;

  assign frame_step = (cfg_i.dt == '0) ? 64'sd1 : longint'(cfg_i.dt);

  `FTB_ASSERT(
      recip_of_frame,
      join_valid_q && recip_ready |-> (longint'(recip) * frame_step <= (64'sd1 <<< FIX_W)) && ((longint'(recip) + 64'sd1) * frame_step > (64'sd1 <<< FIX_W)))
  `FTB_ASSERT(hints_at_start_settled, frame_start_i |-> (hint_count_q == '0) && (debt_q == '0))
  `FTB_ASSERT(frame_starts_empty,
              frame_start_i |-> !join_valid_q && !range_valid_q && (stored_q == '0))

  for (genvar k = 0; k < NUM_LANES; k++) begin : g_hint_checks
    `FTB_ASSERT(hint_only_while_reading, hint_valid_i[k] && hint_ready_o[k] |-> cfg_i.hint_read)
    `FTB_ASSERT(hint_none_beside_debt, (hint_count_q[k] == '0) || (debt_q[k] == '0))
    `FTB_ASSERT(hint_count_bound, hint_count_q[k] <= HintCountW'(HintDepth))
    `FTB_ASSERT(hint_in_order,
                LaneRaysW'(lane_hints_q[k] + LaneRaysW'(debt_q[k])) == LaneRaysW'(
                    lane_rays_q[k] + LaneRaysW'(hint_count_q[k])))
    `FTB_ASSERT(hint_debt_bound, LaneRaysW'(debt_q[k]) <= lane_rays_q[k])
    `FTB_ASSERT(hint_debt_no_wrap, hint_owe[k] |-> debt_q[k] != '1)
    `FTB_ASSERT(hint_needed_held, advance && need[k] |-> held[k])
    `FTB_ASSERT_HS(hint_stable, hint_valid_i[k], hint_ready_o[k], hint_i[k])
  end

  // hinted rays: every ray keeps t_near <= ts <= t_far, misses and outside rays start at zero, and
  // the counts are those of the bundle handed over
  `FTB_ASSERT(perf_of_handover, !ray_pop |-> (perf_hinted_o == '0) && (perf_hint_skipped_o == '0))
  `FTB_ASSERT(perf_hinted_bound, perf_hinted_o <= (LANE_W + 1)'(NUM_LANES))
  `FTB_ASSERT(perf_without_reading, !cfg_i.hint_read |-> perf_hinted_o == '0)
  `FTB_ASSERT_KNOWN(hint_ready_known, hint_ready_o)
  `FTB_ASSERT(
      buffer_parts_in_order,
      (dir_ptr_q - inv_ptr_q) <= PtrW'(INV_LATENCY - DIR_LATENCY) && (inv_ptr_q - done_ptr_q) <= PtrW'(RAY_LATENCY - INV_LATENCY))
  `FTB_ASSERT_KNOWN(ctx_grant_ready_known, ctx_grant_ready_o)
  `FTB_ASSERT_KNOWN(tile_open_valid_known, tile_open_valid_o)
  `FTB_ASSERT_KNOWN(ray_valid_known, ray_valid_o)
  `FTB_ASSERT(ray_known, ray_valid_o |-> !$isunknown(ray_o))

  for (genvar k = 0; k < NUM_LANES; k++) begin : g_lane_checks
    `FTB_ASSERT(lane_pixel,
                ray_valid_o
        |-> (ray_o[k].pix == {ray_o[0].pix[PIX_W-1:2], 2'(k)}) && (ray_o[k].ctx == ray_o[0].ctx))
    `FTB_ASSERT(lane_range, ray_valid_o && ray_o[k].hit |-> ray_o[k].t_near <= ray_o[k].geom.t_far)
    `FTB_ASSERT(lane_miss_zero,
                ray_valid_o && !ray_o[k].hit |-> (ray_o[k].t_near == '0) && (ray_o[k].geom == '0))
    `FTB_ASSERT(lane_outside_miss, ray_valid_o && ray_o[k].outside |-> !ray_o[k].hit)

    // the block's top-left pixel against the image, X0 = 16 tx + r bx
    logic [PIXEL_W+1:0] block_x0;
    logic [PIXEL_W+1:0] block_y0;
    logic               block_outside;

    assign block_x0 = ((PIXEL_W + 2)'(granted_x_q[ray_o[k].ctx]) << $clog2(
        TILE_DIM
    )) + ((PIXEL_W + 2)'(ray_o[k].pix[3:0]) << granted_rate_q[ray_o[k].ctx]);
    assign block_y0 = ((PIXEL_W + 2)'(granted_y_q[ray_o[k].ctx]) << $clog2(
        TILE_DIM
    )) + ((PIXEL_W + 2)'(ray_o[k].pix[7:4]) << granted_rate_q[ray_o[k].ctx]);
    assign block_outside = (block_x0 >= ((PIXEL_W + 2)'(cfg_i.width_tiles) << $clog2(
        TILE_DIM
    ))) || (block_y0 >= ((PIXEL_W + 2)'(cfg_i.height_tiles) << $clog2(
        TILE_DIM
    )));

    `FTB_ASSERT(lane_outside_exact, ray_valid_o |-> ray_o[k].outside == block_outside)
  end

  `FTB_COVER(tile_back_to_back, tile_done ##1 ray_pop)
  `FTB_COVER(grant_while_issuing, grant && issue)
  `FTB_COVER(next_tile_waiting, tile_count == 2'(TileQueueDepth))
  `FTB_COVER(credits_exhausted, tile_valid && !issue)
  `FTB_COVER(rate_2_tile, grant && (granted.rate == RATE_2))
  `FTB_COVER(rate_4_tile, grant && (granted.rate == RATE_4))
  `FTB_COVER(outside_ray, ray_pop && ray_o[0].outside)
  `FTB_COVER(partial_outside_bundle, ray_pop && ray_o[0].outside != ray_o[NUM_LANES-1].outside)
`endif

endmodule
