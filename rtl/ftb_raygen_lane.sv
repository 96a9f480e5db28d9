module ftb_raygen_lane
  import ftb_pkg::*;
  import ftb_raygen_pkg::*;
(
    input  logic                                         clk_i,
    input  logic        [HALF_PIXEL_W-1:0]               coord_x_i,
    input  logic        [            15:0]               cx_i,
    input  logic        [       FIX_W-1:0]               inv_fx_i,
    input  logic        [             2:0][   FIX_W-1:0] rot_col_i,
    input  logic        [             2:0][  TERM_W-1:0] row_term_i,
    input  logic        [             2:0][   ORG_W-1:0] lo_org_i,
    input  logic        [             2:0][EXTENT_W-1:0] extent_i,
    input  logic        [             2:0]               org_inside_i,
    input  logic                                         box_empty_i,
    output logic        [             2:0][   FIX_W-1:0] dir_o,
    output lane_inv_t                                    inv_o,
    output lane_range_t                                  range_o
);

  logic        [          2:0][ DW_W-1:0] dw;
  logic        [          2:0][FIX_W-1:0] dir;
  logic                                   zero;
  logic                                   slab_miss;
  logic        [          2:0][INV_W-1:0] inv;
  logic        [          2:0]            parallel;
  logic        [T_RANGE_W-1:0]            t_near;
  logic        [    FIX_W-1:0]            t_far;
  logic                                   empty;
  lane_range_t                            range_q;

  ftb_raygen_camera u_camera (
      .clk_i     (clk_i),
      .coord_x_i (coord_x_i),
      .cx_i      (cx_i),
      .inv_fx_i  (inv_fx_i),
      .rot_col_i (rot_col_i),
      .row_term_i(row_term_i),
      .dw_o      (dw)
  );

  ftb_raygen_norm u_norm (
      .clk_i (clk_i),
      .dw_i  (dw),
      .dir_o (dir),
      .zero_o(zero)
  );

  for (genvar i = 0; i < 3; i++) begin : g_axis
    ftb_raygen_recip u_recip (
        .clk_i     (clk_i),
        .dir_i     (dir[i]),
        .inv_o     (inv[i]),
        .parallel_o(parallel[i])
    );
  end

  ftb_raygen_delay #(
      .Width(1),
      .Depth(RECIP_LATENCY)
  ) u_miss_delay (
      .clk_i(clk_i),
      .in_i (zero),
      .out_o(slab_miss)
  );

  ftb_raygen_slab u_slab (
      .clk_i       (clk_i),
      .inv_i       (inv),
      .parallel_i  (parallel),
      .miss_i      (slab_miss),
      .lo_org_i    (lo_org_i),
      .extent_i    (extent_i),
      .org_inside_i(org_inside_i),
      .box_empty_i (box_empty_i),
      .t_near_o    (t_near),
      .t_far_o     (t_far),
      .empty_o     (empty)
  );

  // direction and reciprocals go to the output buffer as soon as they are known
  assign dir_o          = dir;
  assign inv_o.inv      = inv;
  assign inv_o.parallel = parallel;

  // hit test, a miss carries zeros
  always_ff @(posedge clk_i) begin
    range_q <= '0;
    if (!empty && (t_near <= T_RANGE_W'(t_far))) begin
      range_q.hit    <= 1'b1;
      range_q.t_near <= FIX_W'(t_near);
      range_q.t_far  <= t_far;
    end
  end

  assign range_o = range_q;

  // checks: a hit has t_near <= t_far and a miss carries zeros, the hit is the slab test's of the
  // edge before, and a ray whose direction was zero never hits
  `include "ftb_assert.svh"
`ifndef FTB_NO_ASSERT
  localparam int unsigned ZeroLatency = RECIP_LATENCY + SLAB_LATENCY + HIT_LATENCY;

  logic slab_known;
  logic slab_hit;

  assign slab_known = !$isunknown({empty, t_near, t_far});
  assign slab_hit   = !empty && (t_near <= T_RANGE_W'(t_far));
`endif
  `FTB_ASSERT_NORST(hit_ordered, ##1 range_o.hit |-> range_o.t_near <= range_o.t_far)
  `FTB_ASSERT_NORST(miss_zero, ##1 !range_o.hit |-> (range_o.t_near == '0) && (range_o.t_far == '0))
  `FTB_ASSERT_NORST(hit_of_slab, ##1 $past(slab_known) |-> range_o.hit == $past(slab_hit))
  `FTB_ASSERT_NORST(zero_direction_misses, ##ZeroLatency $past(zero, ZeroLatency) |-> !range_o.hit)

endmodule
