`include "ftb_assert.svh"

module ftb_raytable_finalize
  import ftb_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic [        2:0][15:0] bg_i,
    input logic [DEPTH_W-1:0]       depth_scale_i,

    // a credit is taken in the cycle the accumulator read is issued
    output logic credit_o,
    input  logic issue_i,

    input logic             in_valid_i,
    input acc_t             in_acc_i,
    input logic [CTX_W-1:0] in_ctx_i,
    input logic [PIX_W-1:0] in_pix_i,

    output logic   out_valid_o,
    input  logic   out_ready_i,
    output pixel_t out_o,

    output logic idle_o
);

  localparam int unsigned OutDepth = 8;
  localparam int unsigned CreditW = $clog2(OutDepth + 1);
  localparam int unsigned HalfW = FIX_W / 2;
  localparam int unsigned BgW = 16;
  localparam int unsigned PartW = HalfW + BgW;
  localparam int unsigned ProdW = FIX_W + BgW;
  localparam int unsigned ColorShift = 15;
  localparam int unsigned DepthShift = 19;
  localparam int unsigned SumW = FIX_W + 2;
  localparam int unsigned DepthSumW = ProdW - DepthShift;
  localparam logic [15:0] BgMax = 16'h8000;

  // credits
  logic [CreditW-1:0] credit_q;
  logic out_pop;

  assign out_pop  = out_valid_o && out_ready_i;
  assign credit_o = credit_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= CreditW'(OutDepth);
    end else begin
      credit_q <= credit_q - CreditW'(issue_i) + CreditW'(out_pop);
    end
  end

  // background weights and depth scale, copied locally so that the widely shared frame
  // registers do not reach the multipliers; no ray reaches finalize in the cycle after a start
  logic [2:0][BgW-1:0] bg_clamped_q;
  logic [DEPTH_W-1:0] depth_scale_q;

  always_ff @(posedge clk_i) begin
    for (int ch = 0; ch < 3; ch++) begin
      bg_clamped_q[ch] <= (bg_i[ch] > BgMax) ? BgMax : bg_i[ch];
    end
    depth_scale_q <= depth_scale_i;
  end

  // partial products
  logic p1_valid_q;
  logic [2:0][PartW-1:0] p1_color_hi_q;
  logic [2:0][PartW-1:0] p1_color_lo_q;
  logic [PartW-1:0] p1_depth_hi_q;
  logic [PartW-1:0] p1_depth_lo_q;
  logic [2:0][FIX_W-1:0] p1_color_q;
  logic [FIX_W-1:0] p1_alpha_q;
  logic [CTX_W-1:0] p1_ctx_q;
  logic [PIX_W-1:0] p1_pix_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      for (int ch = 0; ch < 3; ch++) begin
        p1_color_hi_q[ch] <= PartW'(in_acc_i.trans[FIX_W-1:HalfW]) * PartW'(bg_clamped_q[ch]);
        p1_color_lo_q[ch] <= PartW'(in_acc_i.trans[HalfW-1:0]) * PartW'(bg_clamped_q[ch]);
      end
      p1_depth_hi_q <= PartW'(in_acc_i.depth[FIX_W-1:HalfW]) * PartW'(depth_scale_q);
      p1_depth_lo_q <= PartW'(in_acc_i.depth[HalfW-1:0]) * PartW'(depth_scale_q);
      p1_color_q    <= in_acc_i.color;
      // a transmittance above one gives alpha zero instead of wrapping
      p1_alpha_q    <= (in_acc_i.trans >= ONE_Q1_23) ? '0 : ONE_Q1_23 - in_acc_i.trans;
      p1_ctx_q      <= in_ctx_i;
      p1_pix_q      <= in_pix_i;
    end
  end

  // full products
  logic p2_valid_q;
  logic [2:0][FIX_W:0] p2_bg_term_q;
  logic [DepthSumW-1:0] p2_depth_q;
  logic [2:0][FIX_W-1:0] p2_color_q;
  logic [FIX_W-1:0] p2_alpha_q;
  logic [CTX_W-1:0] p2_ctx_q;
  logic [PIX_W-1:0] p2_pix_q;
  logic [2:0][ProdW-1:0] color_product;
  logic [ProdW-1:0] depth_product;

  always_comb begin
    for (int ch = 0; ch < 3; ch++) begin
      color_product[ch] = (ProdW'(p1_color_hi_q[ch]) << HalfW) + ProdW'(p1_color_lo_q[ch]);
    end
    depth_product = (ProdW'(p1_depth_hi_q) << HalfW) + ProdW'(p1_depth_lo_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_valid_q <= 1'b0;
    end else begin
      p2_valid_q <= p1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (p1_valid_q) begin
      for (int ch = 0; ch < 3; ch++) begin
        p2_bg_term_q[ch] <= (FIX_W + 1)'(color_product[ch] >> ColorShift);
      end
      p2_depth_q <= DepthSumW'(depth_product >> DepthShift);
      p2_color_q <= p1_color_q;
      p2_alpha_q <= p1_alpha_q;
      p2_ctx_q   <= p1_ctx_q;
      p2_pix_q   <= p1_pix_q;
    end
  end

  // color sums and depth clamp
  logic p3_valid_q;
  logic [2:0][SumW-1:0] p3_sum_q;
  logic [DEPTH_W-1:0] p3_depth_q;
  logic [FIX_W-1:0] p3_alpha_q;
  logic [CTX_W-1:0] p3_ctx_q;
  logic [PIX_W-1:0] p3_pix_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p3_valid_q <= 1'b0;
    end else begin
      p3_valid_q <= p2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (p2_valid_q) begin
      for (int ch = 0; ch < 3; ch++) begin
        p3_sum_q[ch] <= SumW'(p2_color_q[ch]) + SumW'(p2_bg_term_q[ch]);
      end
      p3_depth_q <= (p2_depth_q > DepthSumW'({DEPTH_W{1'b1}})) ? {DEPTH_W{1'b1}}
          : DEPTH_W'(p2_depth_q);
      p3_alpha_q <= p2_alpha_q;
      p3_ctx_q <= p2_ctx_q;
      p3_pix_q <= p2_pix_q;
    end
  end

  // conversion
  logic [2:0][FIX_W-1:0] color_clamped;
  pixel_t pixel;

  always_comb begin
    for (int ch = 0; ch < 3; ch++) begin
      color_clamped[ch] = (p3_sum_q[ch] >= SumW'(ONE_Q1_23)) ? ONE_Q1_23 : FIX_W'(p3_sum_q[ch]);
    end
  end

  for (genvar ch = 0; ch < 3; ch++) begin : g_color
    ftb_fp16_from_fixed #(
        .InWidth(FIX_W),
        .Frac   (23)
    ) u_to_fp16 (
        .x_i(color_clamped[ch]),
        .y_o(pixel.rgba[ch])
    );
  end

  ftb_fp16_from_fixed #(
      .InWidth(FIX_W),
      .Frac   (23)
  ) u_alpha_to_fp16 (
      .x_i(p3_alpha_q),
      .y_o(pixel.rgba[3])
  );

  assign pixel.ctx   = p3_ctx_q;
  assign pixel.pix   = p3_pix_q;
  assign pixel.depth = p3_depth_q;

  logic out_in_ready;

  ftb_fifo #(
      .Width($bits(pixel_t)),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (p3_valid_q),
      .in_ready_o (out_in_ready),
      .in_i       (pixel),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_o      (out_o),
      .count_o    ()
  );

  assign idle_o = (32'(credit_q) == OutDepth) && !p1_valid_q && !p2_valid_q && !p3_valid_q;

  `FTB_ASSERT(issue_with_credit, issue_i |-> credit_o)
  `FTB_ASSERT(credit_bound, 32'(credit_q) <= OutDepth)
  `FTB_ASSERT(out_room, p3_valid_q |-> out_in_ready)
  `FTB_ASSERT_HS(out_hs, out_valid_o, out_ready_i, out_o)
  `FTB_ASSERT_KNOWN(out_valid_known, out_valid_o)

endmodule
