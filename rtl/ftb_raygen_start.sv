module ftb_raygen_start
  import ftb_pkg::*;
  import ftb_raygen_pkg::*;
#(
    localparam int unsigned MaskW = PROP_P_MAX
) (
    input  logic              clk_i,
    input  logic [HINT_W-1:0] hint_i,
    input  logic              hit_i,
    input  logic [ FIX_W-1:0] t_near_i,
    input  logic [ FIX_W-1:0] t_far_i,
    input  logic [ FIX_W-1:0] margin_i,
    input  logic [   FIX_W:0] recip_i,
    input  logic [ FIX_W-1:0] step_i,
    input  logic [ MaskW-1:0] interval_mask_i,
    output logic              hit_o,
    output logic [ FIX_W-1:0] t_start_o,
    output logic [ FIX_W-1:0] t_far_o,
    output logic [ FIX_W-1:0] skip_o
);

  localparam int unsigned GapW = FIX_W + 2;
  localparam int unsigned PieceW = 6;
  localparam int unsigned RecipPieces = 4;
  localparam int unsigned TopPieceW = FIX_W + 1 - PieceW * (RecipPieces - 1);
  localparam int unsigned GapPieceW = HALF_W + TopPieceW;
  localparam int unsigned GapPartW = HALF_W + FIX_W + 1;
  localparam int unsigned ProductW = 2 * FIX_W + 1;
  localparam int unsigned StepPieceW = HALF_W + PieceW;
  localparam int unsigned RayW = 1 + 2 * FIX_W;

  logic [     FIX_W-1:0] margin_q;
  logic [       FIX_W:0] recip_q;
  logic [       FIX_W:0] recip_flip_q;
  logic [     FIX_W-1:0] step_q;
  logic [     MaskW-1:0] mask_q;
  logic [     MaskW-1:0] step_mask_q;
  logic [     MaskW-1:0] cross_mask_q;
  logic [     MaskW-1:0] sum_mask_q;
  logic [     FIX_W-1:0] rest_step_q;
  logic [     FIX_W-1:0] cross_rest_q;
  logic [     FIX_W-1:0] sum_rest_q;
  logic [     FIX_W-1:0] gap_q;
  logic [ GapPieceW-1:0] gap_piece_q       [2] [RecipPieces];
  logic [  GapPartW-1:0] gap_part_q        [2];
  logic [     FIX_W-1:0] skip_q;
  logic [StepPieceW-1:0] step_low_piece_q  [2];
  logic [    HALF_W-1:0] step_cross_piece_q[4];
  logic [     FIX_W-1:0] step_skip_q;
  logic [     FIX_W-1:0] step_low_q;
  logic [    HALF_W-1:0] step_cross_q;
  logic [     FIX_W-1:0] cross_skip_q;
  logic [     FIX_W-1:0] sum_q;
  logic [     FIX_W-1:0] sum_skip_q;
  logic [     FIX_W-1:0] sum_near_q;
  logic [     FIX_W-1:0] sum_far_q;
  logic                  sum_hit_q;
  logic [      RayW-1:0] ray_late;
  logic                  hit_q;
  logic [     FIX_W-1:0] t_start_q;
  logic [     FIX_W-1:0] t_far_q;
  logic [     FIX_W-1:0] skip_out_q;

  // local copies of the frame constants, the reciprocal twice with the copy for the high half of
  // the gap complemented so that synthesis keeps both
  always_ff @(posedge clk_i) begin
    margin_q     <= margin_i;
    recip_q      <= recip_i;
    recip_flip_q <= ~recip_i;
    step_q       <= step_i;
    mask_q       <= interval_mask_i;
  end

  // d = (h << 10) - MARGIN - t_near, held as zero when not positive
  logic signed [GapW-1:0] gap;

  assign gap = $signed(
      {2'b00, hint_i, HINT_T_LSB'(0)}
  ) - $signed(
      {2'b00, margin_q}
  ) - $signed(
      {2'b00, t_near_i}
  );

  always_ff @(posedge clk_i) begin
    gap_q <= gap[GapW-1] ? '0 : gap[FIX_W-1:0];
  end

  // d R from the halves of d and 6-bit pieces of R, the top piece 7 bits
  always_ff @(posedge clk_i) begin
    for (int half = 0; half < 2; half++) begin
      logic [FIX_W:0] recip;
      recip = (half == 0) ? recip_q : ~recip_flip_q;
      for (int piece = 0; piece < RecipPieces; piece++) begin
        logic [TopPieceW-1:0] recip_piece;
        recip_piece = (piece == RecipPieces - 1) ? recip[FIX_W-:TopPieceW] :
            TopPieceW'(recip[PieceW*piece+:PieceW]);
        gap_piece_q[half][piece] <= GapPieceW'(gap_q[HALF_W*half+:HALF_W]) * GapPieceW'(recip_piece);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int half = 0; half < 2; half++) begin
      gap_part_q[half] <= GapPartW'(gap_piece_q[half][0])
          + (GapPartW'(gap_piece_q[half][1]) << PieceW)
          + (GapPartW'(gap_piece_q[half][2]) << (2 * PieceW))
          + (GapPartW'(gap_piece_q[half][3]) << (3 * PieceW));
    end
  end

  // k0 = (d R) >> 24, below 2^24 since d < 2^24 and R <= 2^24
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ProductW-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */

  assign product = ProductW'(gap_part_q[0]) + (ProductW'(gap_part_q[1]) << HALF_W);

  always_ff @(posedge clk_i) begin
    skip_q <= product[2*FIX_W-1:FIX_W];
  end

  // k0 DT' modulo 2^24, which is exact because k0 DT' <= d; the high halves meet only in the
  // low 12 bits of the cross terms and the product of both high halves drops out
  logic [HALF_W-1:0] skip_low;
  logic [HALF_W-1:0] skip_high;
  logic [PieceW-1:0] step_piece[4];

  always_comb begin
    skip_low  = skip_q[HALF_W-1:0];
    skip_high = skip_q[FIX_W-1:HALF_W];
    for (int piece = 0; piece < 4; piece++) begin
      step_piece[piece] = step_q[PieceW*piece+:PieceW];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int piece = 0; piece < 2; piece++) begin
      step_low_piece_q[piece] <= StepPieceW'(skip_low) * StepPieceW'(step_piece[piece]);
      step_cross_piece_q[piece] <= skip_high * HALF_W'(step_piece[piece]);
      step_cross_piece_q[piece+2] <= skip_low * HALF_W'(step_piece[piece+2]);
    end
    step_skip_q <= skip_q;
  end

  // with proposals k0 is rounded down to a multiple of S, which takes (k0 & (S - 1)) DT' off the
  // start; the part taken off is at most 7 steps
  always_ff @(posedge clk_i) begin
    rest_step_q <= FIX_W'(skip_q[MaskW-1:0] & mask_q) * step_q;
    step_mask_q <= mask_q;
  end

  always_ff @(posedge clk_i) begin
    step_low_q <= FIX_W'(step_low_piece_q[0]) + (FIX_W'(step_low_piece_q[1]) << PieceW);
    step_cross_q <= step_cross_piece_q[0] + (step_cross_piece_q[1] << PieceW)
        + step_cross_piece_q[2] + (step_cross_piece_q[3] << PieceW);
    cross_skip_q <= step_skip_q;
    cross_rest_q <= rest_step_q;
    cross_mask_q <= step_mask_q;
  end

  // ts = t_near + k0 DT', the ray's range carried alongside
  ftb_raygen_delay #(
      .Width(RayW),
      .Depth(START_LATENCY - 2)
  ) u_ray_delay (
      .clk_i(clk_i),
      .in_i ({hit_i, t_near_i, t_far_i}),
      .out_o(ray_late)
  );

  always_ff @(posedge clk_i) begin
    sum_q      <= ray_late[2*FIX_W-1:FIX_W] + step_low_q + {step_cross_q, HALF_W'(0)};
    sum_skip_q <= cross_skip_q;
    sum_hit_q  <= ray_late[RayW-1];
    sum_near_q <= ray_late[2*FIX_W-1:FIX_W];
    sum_far_q  <= ray_late[FIX_W-1:0];
    sum_rest_q <= cross_rest_q;
    sum_mask_q <= cross_mask_q;
  end

  // a start past t_far falls back to grid point 0, and the rounding follows that check
  always_ff @(posedge clk_i) begin
    hit_q   <= sum_hit_q;
    t_far_q <= sum_far_q;
    if (sum_q > sum_far_q) begin
      t_start_q  <= sum_near_q;
      skip_out_q <= '0;
    end else begin
      t_start_q  <= sum_q - sum_rest_q;
      skip_out_q <= sum_skip_q & ~FIX_W'(sum_mask_q);
    end
  end

  assign hit_o     = hit_q;
  assign t_start_o = t_start_q;
  assign t_far_o   = t_far_q;
  assign skip_o    = skip_out_q;

  // checks against the start of the specification, with R = floor(2^24 / DT') by division, of the
  // ray, reciprocal, DT' and mask of START_LATENCY edges before and MARGIN of one more, while DT'
  // and the mask hold until the k0 DT' stage: k0 and ts as specified, k0 DT' <= d and
  // t_near <= ts <= t_far
  `include "ftb_assert.svh"
`ifndef FTB_NO_ASSERT
  localparam int unsigned StepLag = START_LATENCY - 3;

  logic   [FIX_W-1:0] margin_prev;
  logic               in_known;
  logic               recip_exact;
  longint             step_ref;
  longint             gap_ref;
  longint             skip_ref;
  longint             start_ref;
  longint             skip_final_ref;
  longint             start_final_ref;

  always @(posedge clk_i) begin
    margin_prev <= margin_i;
  end

  always_comb begin
    step_ref = (step_i == '0) ? 64'sd1 : longint'(step_i);
    recip_exact = longint'(recip_i) == ((64'sd1 <<< FIX_W) / step_ref);
    gap_ref = (longint'(hint_i) <<< HINT_T_LSB) - longint'(margin_prev) - longint'(t_near_i);
    skip_ref = ((hint_i == '0) || (gap_ref <= 0)) ? 64'sd0 :
        ((gap_ref * ((64'sd1 <<< FIX_W) / step_ref)) >>> FIX_W);
    start_ref = longint'(t_near_i) + skip_ref * step_ref;
    skip_final_ref = (start_ref > longint'(t_far_i)) ? 64'sd0 :
        (skip_ref & ~longint'(interval_mask_i));
    start_final_ref = longint'(t_near_i) + skip_final_ref * step_ref;
  end

  assign in_known = !$isunknown(
      {hint_i, t_near_i, t_far_i, margin_prev, recip_i, step_i, interval_mask_i}
  );
`endif
  `FTB_ASSERT_NORST(start_of_spec, ##START_LATENCY $past(in_known && recip_exact, START_LATENCY)
                                   && ($past({step_i, interval_mask_i}, StepLag) == $past
                                   ({step_i, interval_mask_i}, START_LATENCY)
                                   ) |-> (longint'(skip_o) == $past(skip_final_ref, START_LATENCY)
                                   ) && (longint'(t_start_o) == $past
                                   (start_final_ref, START_LATENCY)))
  `FTB_ASSERT_NORST(skip_within_gap, ##START_LATENCY $past(in_known && recip_exact, START_LATENCY)
                                     && ($past(step_i, StepLag) == $past(step_i, START_LATENCY)
                                     ) |-> (longint'(skip_o) * $past(step_ref, START_LATENCY)
                                     ) <= (($past(gap_ref, START_LATENCY) > 0) ? $past
                                     (gap_ref, START_LATENCY) : 64'sd0))
  `FTB_ASSERT_NORST(start_after_near, ##START_LATENCY $past(in_known && recip_exact, START_LATENCY)
                                      |-> t_start_o >= $past(t_near_i, START_LATENCY))
  `FTB_ASSERT_NORST(start_before_far, ##START_LATENCY $past(in_known, START_LATENCY) && ($past
                                      (t_near_i, START_LATENCY) <= $past(t_far_i, START_LATENCY)
                                      ) |-> t_start_o <= t_far_o)

endmodule
