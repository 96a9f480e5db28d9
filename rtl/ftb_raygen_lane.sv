module ftb_raygen_lane
  import ftb_pkg::*;
  import ftb_raygen_pkg::*;
(
    input  logic                                clk_i,
    input  logic      [PIXEL_W-1:0]             pixel_x_i,
    input  logic      [       15:0]             cx_i,
    input  logic      [  FIX_W-1:0]             inv_fx_i,
    input  logic      [        2:0][ FIX_W-1:0] rot_col_i,
    input  logic      [        2:0][TERM_W-1:0] row_term_i,
    input  logic      [        2:0][ ORG_W-1:0] neg_org_i,
    input  logic      [        2:0]             org_inside_i,
    output lane_ray_t                           ray_o
);

  logic      [          2:0][ DW_W-1:0] dw;
  logic      [          2:0][FIX_W-1:0] dir;
  logic                                 zero;
  logic                                 slab_miss;
  logic      [          2:0][INV_W-1:0] inv;
  logic      [          2:0]            parallel;
  logic      [T_RANGE_W-1:0]            t_near;
  logic      [    FIX_W-1:0]            t_far;
  logic                                 empty;
  logic      [          2:0][FIX_W-1:0] late_dir;
  logic      [          2:0][INV_W-1:0] late_inv;
  logic      [          2:0]            late_parallel;
  lane_ray_t                            ray_q;

  ftb_raygen_camera u_camera (
      .clk_i     (clk_i),
      .pixel_x_i (pixel_x_i),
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
      .neg_org_i   (neg_org_i),
      .org_inside_i(org_inside_i),
      .t_near_o    (t_near),
      .t_far_o     (t_far),
      .empty_o     (empty)
  );

  ftb_raygen_delay #(
      .Width(3 * FIX_W),
      .Depth(RECIP_LATENCY + SLAB_LATENCY)
  ) u_dir_delay (
      .clk_i(clk_i),
      .in_i (dir),
      .out_o(late_dir)
  );

  ftb_raygen_delay #(
      .Width(3 * INV_W + 3),
      .Depth(SLAB_LATENCY)
  ) u_inv_delay (
      .clk_i(clk_i),
      .in_i ({inv, parallel}),
      .out_o({late_inv, late_parallel})
  );

  // hit test, a miss carries zeros
  always_ff @(posedge clk_i) begin
    ray_q <= '0;
    if (!empty && (t_near <= T_RANGE_W'(t_far))) begin
      ray_q.hit      <= 1'b1;
      ray_q.t_near   <= FIX_W'(t_near);
      ray_q.dir      <= late_dir;
      ray_q.inv      <= late_inv;
      ray_q.parallel <= late_parallel;
      ray_q.t_far    <= t_far;
    end
  end

  assign ray_o = ray_q;

endmodule
