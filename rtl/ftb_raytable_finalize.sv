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
    /* verilator lint_off UNUSEDSIGNAL */
    input acc_t             in_acc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [CTX_W-1:0] in_ctx_i,
    input logic [PIX_W-1:0] in_pix_i,

    output logic   out_valid_o,
    input  logic   out_ready_i,
    output pixel_t out_o,

    output logic idle_o
);

  localparam int unsigned OutDepth = 8;
  localparam int unsigned CreditW = $clog2(OutDepth + 1);
  localparam int unsigned NumParts = 4;
  localparam int unsigned SliceW = FIX_W / NumParts;
  localparam int unsigned BgW = 16;
  localparam int unsigned PartW = SliceW + BgW;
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

  // partial products of 6-bit slices, so that each multiply has few rows
  logic p1_valid_q;
  logic [2:0][NumParts-1:0][PartW-1:0] p1_color_part_q;
  logic [NumParts-1:0][PartW-1:0] p1_depth_part_q;
  logic [2:0][FIX_W-1:0] p1_color_q;
  logic [FIX_W-1:0] p1_alpha_q;
  logic [CTX_W-1:0] p1_ctx_q;
  logic [PIX_W-1:0] p1_pix_q;
  logic [HINT_W-1:0] p1_hint_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      for (int part = 0; part < NumParts; part++) begin
        for (int ch = 0; ch < 3; ch++) begin
          p1_color_part_q[ch][part] <= PartW'(in_acc_i.trans[SliceW*part+:SliceW])
              * PartW'(bg_clamped_q[ch]);
        end
        p1_depth_part_q[part] <= PartW'(in_acc_i.depth[SliceW*part+:SliceW])
            * PartW'(depth_scale_q);
      end
      p1_color_q <= in_acc_i.color;
      // a transmittance above one gives alpha zero instead of wrapping
      p1_alpha_q <= (in_acc_i.trans >= ONE_Q1_23) ? '0 : ONE_Q1_23 - in_acc_i.trans;
      p1_ctx_q   <= in_ctx_i;
      p1_pix_q   <= in_pix_i;
      p1_hint_q  <= in_acc_i.front_found ? in_acc_i.front : '0;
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
  logic [HINT_W-1:0] p2_hint_q;
  logic [2:0][ProdW-1:0] color_product;
  logic [ProdW-1:0] depth_product;

  always_comb begin
    for (int ch = 0; ch < 3; ch++) begin
      color_product[ch] = '0;
      for (int part = 0; part < NumParts; part++) begin
        color_product[ch] += ProdW'(p1_color_part_q[ch][part]) << (SliceW * part);
      end
    end
    depth_product = '0;
    for (int part = 0; part < NumParts; part++) begin
      depth_product += ProdW'(p1_depth_part_q[part]) << (SliceW * part);
    end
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
      p2_hint_q  <= p1_hint_q;
    end
  end

  // alpha is converted a stage ahead of the colors, which still need their sums
  logic [FP16_W-1:0] alpha_fp16;

  ftb_fp16_from_fixed #(
      .InWidth(FIX_W),
      .Frac   (23)
  ) u_alpha_to_fp16 (
      .x_i(p2_alpha_q),
      .y_o(alpha_fp16)
  );

  // color sums and clamps
  logic [2:0][SumW-1:0] color_sum;
  logic p3_valid_q;
  logic [2:0][FIX_W-1:0] p3_color_q;
  logic [DEPTH_W-1:0] p3_depth_q;
  logic [FP16_W-1:0] p3_alpha_q;
  logic [CTX_W-1:0] p3_ctx_q;
  logic [PIX_W-1:0] p3_pix_q;
  logic [HINT_W-1:0] p3_hint_q;

  always_comb begin
    for (int ch = 0; ch < 3; ch++) begin
      color_sum[ch] = SumW'(p2_color_q[ch]) + SumW'(p2_bg_term_q[ch]);
    end
  end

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
        p3_color_q[ch] <= (color_sum[ch] >= SumW'(ONE_Q1_23)) ? ONE_Q1_23 : FIX_W'(color_sum[ch]);
      end
      p3_depth_q <= (p2_depth_q > DepthSumW'({DEPTH_W{1'b1}})) ? {DEPTH_W{1'b1}}
          : DEPTH_W'(p2_depth_q);
      p3_alpha_q <= alpha_fp16;
      p3_ctx_q <= p2_ctx_q;
      p3_pix_q <= p2_pix_q;
      p3_hint_q <= p2_hint_q;
    end
  end

  // conversion
  pixel_t pixel;

  for (genvar ch = 0; ch < 3; ch++) begin : g_color
    ftb_fp16_from_fixed #(
        .InWidth(FIX_W),
        .Frac   (23)
    ) u_to_fp16 (
        .x_i(p3_color_q[ch]),
        .y_o(pixel.rgba[ch])
    );
  end

  assign pixel.rgba[3] = p3_alpha_q;

  assign pixel.ctx = p3_ctx_q;
  assign pixel.pix = p3_pix_q;
  assign pixel.outside = 1'b0;
  assign pixel.depth = p3_depth_q;
  assign pixel.hint = p3_hint_q;

  // converted pixel, registered ahead of the output queue
  logic   p4_valid_q;
  pixel_t p4_pixel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p4_valid_q <= 1'b0;
    end else begin
      p4_valid_q <= p3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (p3_valid_q) begin
      p4_pixel_q <= pixel;
    end
  end

  logic out_in_ready;

  ftb_fifo #(
      .Width($bits(pixel_t)),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (p4_valid_q),
      .in_ready_o (out_in_ready),
      .in_i       (p4_pixel_q),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_o      (out_o),
      .count_o    ()
  );

  assign idle_o = (32'(credit_q) == OutDepth) && !p1_valid_q && !p2_valid_q && !p3_valid_q
      && !p4_valid_q;

  `FTB_ASSERT(issue_with_credit, issue_i |-> credit_o)
  `FTB_ASSERT(credit_bound, 32'(credit_q) <= OutDepth)
  `FTB_ASSERT(out_room, p4_valid_q |-> out_in_ready)
  `FTB_ASSERT_HS(out_hs, out_valid_o, out_ready_i, out_o)
  `FTB_ASSERT_KNOWN(out_valid_known, out_valid_o)

endmodule
