module ftb_raygen_slab
  import ftb_pkg::*;
  import ftb_raygen_pkg::*;
(
    input  logic                               clk_i,
    input  logic [          2:0][   INV_W-1:0] inv_i,
    input  logic [          2:0]               parallel_i,
    input  logic                               miss_i,
    input  logic [          2:0][   ORG_W-1:0] lo_org_i,
    input  logic [          2:0][EXTENT_W-1:0] extent_i,
    input  logic [          2:0]               org_inside_i,
    input  logic                               box_empty_i,
    output logic [T_RANGE_W-1:0]               t_near_o,
    output logic [    FIX_W-1:0]               t_far_o,
    output logic                               empty_o
);

  localparam int unsigned OrgSplit = 12;
  localparam int unsigned ProdW = INV_W + OrgSplit + 1;
  localparam int unsigned ExtentProdW = INV_W + EXTENT_W + 1;
  localparam int unsigned InvSplit = 15;
  localparam int unsigned PartW = InvSplit + OrgSplit + 2;
  localparam int unsigned PieceSplit = 4;
  localparam int unsigned Pieces = OrgSplit / PieceSplit;
  localparam int unsigned PieceW = InvSplit + PieceSplit + 2;
  localparam int unsigned CellShift = 15;
  localparam int unsigned FracW = 16;
  localparam int unsigned RawW = SLAB_W - FracW;
  localparam logic [T_RANGE_W-1:0] NearMax = T_RANGE_W'(1 << FIX_W);
  localparam logic [FIX_W-1:0] FarMax = '1;

  logic        [            2:0][   ORG_W-1:0] lo_org_q;
  logic        [            2:0][EXTENT_W-1:0] extent_q;
  logic        [            2:0][EXTENT_W-1:0] extent_flip_q;
  logic        [            2:0]               org_inside_q;
  logic                                        box_empty_q;
  logic signed [     PieceW-1:0]               ta_low_piece_q   [3] [2] [Pieces];
  logic signed [     PieceW-1:0]               ta_high_piece_q  [3] [2] [Pieces];
  logic signed [     PieceW-1:0]               extent_low_q     [3] [2];
  logic signed [     InvSplit:0]               extent_top_q     [3] [2];
  logic        [            2:0]               piece_neg_q;
  logic        [            2:0]               piece_parallel_q;
  logic                                        piece_miss_q;
  logic signed [      PartW-1:0]               ta_low_part_q    [3] [2];
  logic signed [      PartW-1:0]               ta_high_part_q   [3] [2];
  logic signed [      PartW-1:0]               extent_part_q    [3] [2];
  logic        [            2:0]               part_neg_q;
  logic        [            2:0]               part_parallel_q;
  logic                                        part_miss_q;
  logic signed [      ProdW-1:0]               ta_low_q         [3];
  logic signed [      ProdW-1:0]               ta_high_q        [3];
  logic signed [ExtentProdW-1:0]               extent_inv_q     [3];
  logic        [            2:0]               prod_neg_q;
  logic        [            2:0]               prod_parallel_q;
  logic                                        prod_miss_q;
  logic signed [     SLAB_W-1:0]               near_ta_q        [3];
  logic signed [     SLAB_W-1:0]               near_tb_q        [3];
  logic        [            2:0]               near_neg_q;
  logic        [            2:0]               near_parallel_q;
  logic                                        near_miss_q;
  logic        [  T_RANGE_W-1:0]               lo_q             [3];
  logic        [      FIX_W-1:0]               hi_q             [3];
  logic        [            2:0]               hi_neg_q;
  logic        [            2:0]               outside_q;
  logic                                        axis_miss_q;
  logic        [  T_RANGE_W-1:0]               t_near_q;
  logic        [      FIX_W-1:0]               t_far_q;
  logic                                        empty_q;

  // local copy of the frame constants
  always_ff @(posedge clk_i) begin
    lo_org_q      <= lo_org_i;
    extent_q      <= extent_i;
    extent_flip_q <= ~extent_i;
    org_inside_q  <= org_inside_i;
    box_empty_q   <= box_empty_i;
  end

  // ta = (box_lo - o) inv from the halves of inv and the nibbles of box_lo - o, the top one with the
  // sign and a bit more, and the box extent times each half of inv. Each lo_org_q bit drives both
  // halves, so the nibbles keep the product trees short under that fan-out. The extent is held
  // twice, the copy for the high half complemented so that synthesis keeps both, and its top bit
  // selects inv_half instead of widening the product, which missed the clock by 160 ps with one
  // copy driving both halves.
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < 3; i++) begin
      for (int half = 0; half < 2; half++) begin
        logic signed [InvSplit:0] inv_half;
        logic [EXTENT_W-1:0] extent;
        inv_half = (half == 0) ? $signed({1'b0, inv_i[i][InvSplit-1:0]}) :
            (InvSplit + 1)'($signed(inv_i[i][INV_W-1:InvSplit]));
        for (int piece = 0; piece < Pieces; piece++) begin
          logic signed [PieceSplit:0] low_nibble;
          logic signed [PieceSplit:0] high_nibble;
          low_nibble = $signed({1'b0, lo_org_q[i][PieceSplit*piece+:PieceSplit]});
          high_nibble = (piece == Pieces - 1) ? $signed(lo_org_q[i][ORG_W-1-:PieceSplit+1]) :
              $signed({1'b0, lo_org_q[i][OrgSplit+PieceSplit*piece+:PieceSplit]});
          ta_low_piece_q[i][half][piece]  <= inv_half * low_nibble;
          ta_high_piece_q[i][half][piece] <= inv_half * high_nibble;
        end
        extent = (half == 0) ? extent_q[i] : ~extent_flip_q[i];
        extent_low_q[i][half] <= inv_half * $signed({1'b0, extent[PieceSplit-1:0]});
        extent_top_q[i][half] <= extent[PieceSplit] ? inv_half : '0;
      end
      piece_neg_q[i] <= inv_i[i][INV_W-1];
    end
    piece_parallel_q <= parallel_i;
    piece_miss_q     <= miss_i || box_empty_q;
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < 3; i++) begin
      for (int half = 0; half < 2; half++) begin
        ta_low_part_q[i][half] <= PartW'(ta_low_piece_q[i][half][0])
            + (PartW'(ta_low_piece_q[i][half][1]) <<< PieceSplit)
            + (PartW'(ta_low_piece_q[i][half][2]) <<< (2 * PieceSplit));
        ta_high_part_q[i][half] <= PartW'(ta_high_piece_q[i][half][0])
            + (PartW'(ta_high_piece_q[i][half][1]) <<< PieceSplit)
            + (PartW'(ta_high_piece_q[i][half][2]) <<< (2 * PieceSplit));
        extent_part_q[i][half] <= PartW'(extent_low_q[i][half])
            + (PartW'(extent_top_q[i][half]) <<< PieceSplit);
      end
    end
    part_neg_q      <= piece_neg_q;
    part_parallel_q <= piece_parallel_q;
    part_miss_q     <= piece_miss_q;
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < 3; i++) begin
      ta_low_q[i] <= ProdW'(ta_low_part_q[i][0]) + (ProdW'(ta_low_part_q[i][1]) <<< InvSplit);
      ta_high_q[i] <= ProdW'(ta_high_part_q[i][0]) + (ProdW'(ta_high_part_q[i][1]) <<< InvSplit);
      extent_inv_q[i] <= ExtentProdW'(extent_part_q[i][0])
          + (ExtentProdW'(extent_part_q[i][1]) <<< InvSplit);
    end
    prod_neg_q      <= part_neg_q;
    prod_parallel_q <= part_parallel_q;
    prod_miss_q     <= part_miss_q;
  end

  // tb = (box_hi - o) inv = ta + 2^15 (bhi + 1 - blo) inv
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < 3; i++) begin
      near_ta_q[i] <= SLAB_W'(ta_low_q[i]) + (SLAB_W'(ta_high_q[i]) <<< OrgSplit);
      near_tb_q[i] <= SLAB_W'(ta_low_q[i]) + (SLAB_W'(ta_high_q[i]) <<< OrgSplit)
          + (SLAB_W'(extent_inv_q[i]) <<< CellShift);
    end
    near_neg_q      <= prod_neg_q;
    near_parallel_q <= prod_parallel_q;
    near_miss_q     <= prod_miss_q;
  end

  // per axis range, lo rounded up and clamped to [0, 2^24], hi rounded down
  logic signed [SLAB_W-1:0] t_entry[3];
  logic signed [SLAB_W-1:0] t_exit [3];
  logic signed [  RawW-1:0] lo_raw [3];
  logic signed [  RawW-1:0] hi_raw [3];

  always_comb begin
    for (int i = 0; i < 3; i++) begin
      t_entry[i] = near_neg_q[i] ? near_tb_q[i] : near_ta_q[i];
      t_exit[i]  = near_neg_q[i] ? near_ta_q[i] : near_tb_q[i];
      lo_raw[i]  = RawW'((t_entry[i] + SLAB_W'((1 << FracW) - 1)) >>> FracW);
      hi_raw[i]  = RawW'(t_exit[i] >>> FracW);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < 3; i++) begin
      if (near_parallel_q[i]) begin
        lo_q[i]     <= '0;
        hi_q[i]     <= FarMax;
        hi_neg_q[i] <= 1'b0;
      end else begin
        if (lo_raw[i] < 0) begin
          lo_q[i] <= '0;
        end else if (lo_raw[i] > $signed(RawW'(NearMax))) begin
          lo_q[i] <= NearMax;
        end else begin
          lo_q[i] <= T_RANGE_W'(lo_raw[i]);
        end
        hi_q[i]     <= (hi_raw[i] > $signed(RawW'(FarMax))) ? FarMax : FIX_W'(hi_raw[i]);
        hi_neg_q[i] <= hi_raw[i] < 0;
      end
      outside_q[i] <= near_parallel_q[i] && !org_inside_q[i];
    end
    axis_miss_q <= near_miss_q;
  end

  // t_near and t_far over the axes
  logic [T_RANGE_W-1:0] near_01;
  logic [    FIX_W-1:0] far_01;

  assign near_01 = (lo_q[1] > lo_q[0]) ? lo_q[1] : lo_q[0];
  assign far_01  = (hi_q[1] < hi_q[0]) ? hi_q[1] : hi_q[0];

  always_ff @(posedge clk_i) begin
    t_near_q <= (lo_q[2] > near_01) ? lo_q[2] : near_01;
    t_far_q  <= (hi_q[2] < far_01) ? hi_q[2] : far_01;
    empty_q  <= axis_miss_q || (hi_neg_q != '0) || (outside_q != '0);
  end

  assign t_near_o = t_near_q;
  assign t_far_o  = t_far_q;
  assign empty_o  = empty_q;

  // checks against the slab test of the specification, whose ta and tb are taken here as the
  // products and ordered by min and max rather than by the sign of inv: of the reciprocals,
  // parallel flags and miss of six edges before, the frame constants of seven and the inside flags
  // of three. The ray hits (not empty and t_near <= t_far) exactly when the specification's ray
  // does, and then t_near and t_far are the specification's. t_near never passes 2^24.
  `include "ftb_assert.svh"
`ifndef FTB_NO_ASSERT
  localparam longint FarLimit = (64'sd1 <<< FIX_W) - 1;

  logic   [2:0][   ORG_W-1:0] lo_org_prev;
  logic   [2:0][EXTENT_W-1:0] extent_prev;
  logic                       box_empty_prev;
  logic   [2:0][         2:0] parallel_late;
  logic                       in_known;
  logic                       inner;
  longint                     near_ref;
  longint                     far_ref;
  logic                       open;
  logic                       outside;
  logic                       hit;

  // the frame constants as the first stage takes them, and the parallel flags of three edges
  // before, which meet the inside flags
  always @(posedge clk_i) begin
    lo_org_prev    <= lo_org_i;
    extent_prev    <= extent_i;
    box_empty_prev <= box_empty_i;
    parallel_late  <= {parallel_late[1:0], parallel_i};
  end

  // the range over the axes that are not parallel
  always_comb begin
    near_ref = 0;
    far_ref  = FarLimit;
    for (int i = 0; i < 3; i++) begin
      longint inv;
      longint ta;
      longint tb;
      longint lo;
      longint hi;
      inv = longint'($signed(inv_i[i]));
      ta = $signed(lo_org_prev[i]) * inv;
      tb = (longint'($signed(lo_org_prev[i])) + (longint'(extent_prev[i]) <<< 15)) * inv;
      lo = -((-((ta < tb) ? ta : tb)) >>> 16);
      hi = ((ta > tb) ? ta : tb) >>> 16;
      near_ref = (!parallel_i[i] && (lo > near_ref)) ? lo : near_ref;
      far_ref = (!parallel_i[i] && (hi < far_ref)) ? hi : far_ref;
    end
  end

  assign in_known = !$isunknown(
      {inv_i, parallel_i, miss_i, lo_org_prev, extent_prev, box_empty_prev}
  );
  assign open = !miss_i && !box_empty_prev && (near_ref <= far_ref);
  assign outside = (parallel_late[2] & ~org_inside_i) != '0;
  assign inner = !$isunknown({parallel_late[2], org_inside_i}) && !outside;
  assign hit = !empty_o && (T_RANGE_W'(t_far_o) >= t_near_o);
`endif
  `FTB_ASSERT_NORST(hit_of_slab, ##7 $past(in_known, 6) && $past(inner, 3) |-> hit == $past(open, 6
                                                                                               ))
  `FTB_ASSERT_NORST(outside_misses, ##7 $past(outside, 3) |-> !hit)
  `FTB_ASSERT_NORST(near_of_slab, ##7 $past(in_known, 6) && hit |-> longint'(t_near_o) == $past
                                  (near_ref, 6))
  `FTB_ASSERT_NORST(far_of_slab, ##7 $past(in_known, 6) && hit |-> longint'(t_far_o) == $past
                                 (far_ref, 6))
  `FTB_ASSERT_NORST(near_in_range, ##2 t_near_o <= T_RANGE_W'(1 << FIX_W))

endmodule
