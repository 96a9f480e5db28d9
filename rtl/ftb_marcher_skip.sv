`include "ftb_assert.svh"

module ftb_marcher_skip
  import ftb_pkg::*;
#(
    parameter  int unsigned TagW     = 1,
    parameter  int unsigned RecipW   = 27,
    parameter  int unsigned RecipExp = 26,
    localparam int unsigned TW       = FIX_W + 1,
    localparam int unsigned BoundW   = 29,
    localparam int unsigned Latency  = 12,
    localparam int unsigned CountW   = 4
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic [ FIX_W-1:0]             dt_i,
    input  logic [RecipW-1:0]             recip_i,
    input  logic                          in_valid_i,
    input  logic [  TagW-1:0]             in_tag_i,
    input  logic [    TW-1:0]             in_t_i,
    input  logic [       2:0]             in_negative_i,
    input  logic                          in_wide_i,
    input  logic [       2:0][ FIX_W-1:0] in_pos_i,
    input  logic [       2:0][BoundW-1:0] in_bound_i,
    output logic                          out_valid_o,
    output logic [  TagW-1:0]             out_tag_o,
    output logic [    TW-1:0]             out_t_o,
    output logic [CountW-1:0]             out_count_o,
    output logic                          out_long_o
);

  localparam int unsigned CellShift = 20;
  localparam int unsigned BlockShift = 22;
  localparam int unsigned GapW = BlockShift;
  localparam int unsigned BoundLoW = 14;
  localparam int unsigned BoundHiW = BoundW - BoundLoW;
  localparam int unsigned TimeShift = 21;
  localparam int unsigned RecipLoW = 14;
  localparam int unsigned RecipHiW = RecipW - RecipLoW;
  localparam int unsigned DtLoW = 12;
  localparam int unsigned DtHiW = FIX_W - DtLoW;
  localparam int unsigned SumW = TW + 2;
  localparam int unsigned PieceW = 7;
  localparam int unsigned Pieces = 4;
  localparam int unsigned PaddedW = PieceW * Pieces;
  localparam logic [TW-1:0] TMax = '1;

  logic [Latency-1:0] valid_q;
  logic [Latency-1:0][TagW-1:0] tag_q;
  logic [Latency-1:0][TW-1:0] t_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], in_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    tag_q[0] <= in_tag_i;
    t_q[0]   <= in_t_i;
    for (int unsigned s = 1; s < Latency; s++) begin
      tag_q[s] <= tag_q[s-1];
      t_q[s]   <= t_q[s-1];
    end
  end

  // distance to the face of the coarse cell, or of the block of 4^3 coarse cells when the
  // whole block is empty, less one, in position units; the position is clamped to the grid,
  // so a ray in an outer cell never leaves it through the outer face
  logic [2:0][GapW-1:0] gap_q;
  logic [2:0][BoundW-1:0] bound_q;
  logic [2:0] outer_q;
  logic [2:0] outer_q2;
  logic [2:0] outer_q3;

  always_ff @(posedge clk_i) begin
    for (int axis = 0; axis < 3; axis++) begin
      logic [ CellShift-1:0] cell_gap;
      logic [BlockShift-1:0] block_gap;
      cell_gap = in_negative_i[axis] ? in_pos_i[axis][CellShift-1:0]
          : ~in_pos_i[axis][CellShift-1:0];
      block_gap = in_negative_i[axis] ? in_pos_i[axis][BlockShift-1:0]
          : ~in_pos_i[axis][BlockShift-1:0];
      gap_q[axis]   <= in_wide_i ? block_gap : GapW'(cell_gap);
      bound_q[axis] <= in_bound_i[axis];
      if (in_wide_i) begin
        outer_q[axis] <= in_negative_i[axis] ? (in_pos_i[axis][FIX_W-1:BlockShift] == '0)
            : (in_pos_i[axis][FIX_W-1:BlockShift] == '1);
      end else begin
        outer_q[axis] <= in_negative_i[axis] ? (in_pos_i[axis][FIX_W-1:CellShift] == '0)
            : (in_pos_i[axis][FIX_W-1:CellShift] == '1);
      end
    end
    outer_q2 <= outer_q;
    outer_q3 <= outer_q2;
  end

  // gap times the reciprocal bound, each operand in pieces; kept inline, because with one
  // ftb_marcher_product per axis the marcher's layout estimate from synthesis was 100 ps worse
  logic [2:0][GapW+BoundHiW-1:0] cross_hi_q;
  logic [2:0][GapW+BoundLoW-1:0] cross_lo_q;

  logic [2:0][Pieces-1:0][PieceW+BoundHiW-1:0] cross_part_hi_q;
  logic [2:0][Pieces-1:0][PieceW+BoundLoW-1:0] cross_part_lo_q;

  always_ff @(posedge clk_i) begin
    for (int axis = 0; axis < 3; axis++) begin
      logic [PaddedW-1:0] gap;
      gap = PaddedW'(gap_q[axis]);
      for (int piece = 0; piece < Pieces; piece++) begin
        cross_part_hi_q[axis][piece] <= gap[PieceW*piece+:PieceW] * bound_q[axis][BoundW-1:BoundLoW];
        cross_part_lo_q[axis][piece] <= gap[PieceW*piece+:PieceW] * bound_q[axis][BoundLoW-1:0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int axis = 0; axis < 3; axis++) begin
      cross_hi_q[axis] <= ((GapW + BoundHiW)'(cross_part_hi_q[axis][3]) << (3 * PieceW))
          + ((GapW + BoundHiW)'(cross_part_hi_q[axis][2]) << (2 * PieceW))
          + ((GapW + BoundHiW)'(cross_part_hi_q[axis][1]) << PieceW)
          + (GapW + BoundHiW)'(cross_part_hi_q[axis][0]);
      cross_lo_q[axis] <= ((GapW + BoundLoW)'(cross_part_lo_q[axis][3]) << (3 * PieceW))
          + ((GapW + BoundLoW)'(cross_part_lo_q[axis][2]) << (2 * PieceW))
          + ((GapW + BoundLoW)'(cross_part_lo_q[axis][1]) << PieceW)
          + (GapW + BoundLoW)'(cross_part_lo_q[axis][0]);
    end
  end

  // last t offset still inside the cell along each axis
  logic [2:0][TW-1:0] reach_q;

  always_ff @(posedge clk_i) begin
    for (int axis = 0; axis < 3; axis++) begin
      logic [GapW+BoundW-TimeShift:0] whole;
      whole = (GapW + BoundW - TimeShift + 1)'((((GapW + BoundW + 1)'(cross_hi_q[axis]) << BoundLoW)
          + (GapW + BoundW + 1)'(cross_lo_q[axis])) >> TimeShift);
      if (outer_q3[axis] || (whole > (GapW + BoundW - TimeShift + 1)'(TMax))) begin
        reach_q[axis] <= TMax;
      end else begin
        reach_q[axis] <= TW'(whole);
      end
    end
  end

  // closest face
  logic [TW-1:0] reach_min_q;

  always_ff @(posedge clk_i) begin
    logic [TW-1:0] near01;
    near01 = (reach_q[0] < reach_q[1]) ? reach_q[0] : reach_q[1];
    reach_min_q <= (near01 < reach_q[2]) ? near01 : reach_q[2];
  end

  // whole points inside the reach from the frame reciprocal of dt, low by at most one
  logic [TW+RecipHiW-1:0] steps_hi;
  logic [TW+RecipLoW-1:0] steps_lo;
  logic [TW-1:0] reach_q4;
  logic [TW-1:0] reach_q5;

  ftb_marcher_product #(
      .XW    (TW),
      .YW    (RecipW),
      .LoW   (RecipLoW),
      .PieceW(PieceW),
      .Pieces(Pieces)
  ) u_steps (
      .clk_i(clk_i),
      .x_i  (reach_min_q),
      .y_i  (recip_i),
      .hi_o (steps_hi),
      .lo_o (steps_lo)
  );

  always_ff @(posedge clk_i) begin
    reach_q4 <= reach_min_q;
    reach_q5 <= reach_q4;
  end

  logic [  TW-1:0] steps_q;
  logic [SumW-1:0] reach_q6;

  always_ff @(posedge clk_i) begin
    logic [TW+RecipW:0] full;
    full = ((TW + RecipW + 1)'(steps_hi) << RecipLoW) + (TW + RecipW + 1)'(steps_lo);
    steps_q  <= TW'(full >> RecipExp);
    reach_q6 <= SumW'(reach_q5);
  end

  // grid points passed, modulo 16
  logic [CountW-1:0] steps_low_q7;
  logic [CountW-1:0] steps_low_q8;
  logic steps_high_q7;
  logic steps_high_q8;

  always_ff @(posedge clk_i) begin
    steps_low_q7  <= steps_q[CountW-1:0];
    steps_high_q7 <= steps_q[TW-1:CountW] != '0;
    steps_low_q8  <= steps_low_q7;
    steps_high_q8 <= steps_high_q7;
  end

  // the counted steps as a t offset
  logic [TW+DtHiW-1:0] span_hi;
  logic [TW+DtLoW-1:0] span_lo;
  logic [SumW-1:0] reach_less_q6;
  logic [SumW-1:0] reach_less_q;

  ftb_marcher_product #(
      .XW    (TW),
      .YW    (FIX_W),
      .LoW   (DtLoW),
      .PieceW(PieceW),
      .Pieces(Pieces)
  ) u_span (
      .clk_i(clk_i),
      .x_i  (steps_q),
      .y_i  (dt_i),
      .hi_o (span_hi),
      .lo_o (span_lo)
  );

  always_ff @(posedge clk_i) begin
    reach_less_q6 <= reach_q6 - SumW'(dt_i);
    reach_less_q  <= reach_less_q6;
  end

  logic [SumW-1:0] span_q;
  logic [SumW-1:0] reach_less_q8;
  logic [CountW-1:0] steps_low_q9;
  logic steps_high_q9;

  always_ff @(posedge clk_i) begin
    logic [TW+FIX_W:0] full;
    full = ((TW + FIX_W + 1)'(span_hi) << DtLoW) + (TW + FIX_W + 1)'(span_lo);
    span_q        <= (full >= (TW + FIX_W + 1)'(TMax)) ? SumW'(TMax) : SumW'(full);
    reach_less_q8 <= reach_less_q;
    steps_low_q9  <= steps_low_q8;
    steps_high_q9 <= steps_high_q8;
  end

  // the point after the counted ones is inside the cell, the one after it too when the
  // count came out low; reach_less is negative when dt alone passes the reach. Both sums are
  // formed beside the compare, so only a select follows it.
  logic [SumW-1:0] landing_q;
  logic [CountW-1:0] count_q;
  logic count_long_q;

  always_ff @(posedge clk_i) begin
    logic extra;
    logic [SumW-1:0] landing_one;
    logic [SumW-1:0] landing_two;
    logic [CountW:0] count;
    extra = !reach_less_q8[SumW-1] && (span_q <= reach_less_q8);
    landing_one = span_q + SumW'(dt_i);
    landing_two = span_q + SumW'({dt_i, 1'b0});
    landing_q <= extra ? landing_two : landing_one;
    count = (CountW + 1)'(steps_low_q9) + (extra ? (CountW + 1)'(2) : (CountW + 1)'(1));
    count_q      <= count[CountW-1:0];
    count_long_q <= steps_high_q9 || count[CountW];
  end

  // new t
  logic out_valid_q;
  logic [TagW-1:0] out_tag_q;
  logic [TW-1:0] out_t_q;
  logic [CountW-1:0] out_count_q;
  logic out_long_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= valid_q[Latency-1];
    end
  end

  always_ff @(posedge clk_i) begin
    logic [SumW-1:0] sum;
    sum = SumW'(t_q[Latency-1]) + landing_q;
    out_tag_q   <= tag_q[Latency-1];
    out_t_q     <= (sum > SumW'(TMax)) ? TMax : sum[TW-1:0];
    out_count_q <= count_q;
    out_long_q  <= count_long_q;
  end

  assign out_valid_o = out_valid_q;
  assign out_tag_o   = out_tag_q;
  assign out_t_o     = out_t_q;
  assign out_count_o = out_count_q;
  assign out_long_o  = out_long_q;

`ifndef FTB_NO_ASSERT
  logic [TW-1:0] base_t_q;

  always_ff @(posedge clk_i) begin
    base_t_q <= t_q[Latency-1];
  end
`endif

  // landing count
`ifndef FTB_NO_ASSERT
  logic count_exact;

  assign count_exact = 64'(out_t_o) == 64'(base_t_q) + 64'(out_count_o) * 64'(dt_i);
`endif

  `FTB_ASSERT(out_count_exact, out_valid_o && !out_long_o && (out_t_o != TMax) |-> count_exact)
  `FTB_ASSERT_KNOWN(out_valid_known, out_valid_o)
  `FTB_ASSERT(out_known, out_valid_o |-> !$isunknown({out_tag_o, out_t_o, out_count_o, out_long_o}))

endmodule
