module ftb_raygen_coord
  import ftb_pkg::*;
  import ftb_raygen_pkg::*;
(
    input  logic                    clk_i,
    input  logic [HALF_PIXEL_W-1:0] coord_i,
    input  logic [            15:0] center_i,
    input  logic [       FIX_W-1:0] inv_focal_i,
    output logic [       FIX_W-1:0] camera_o
);

  localparam int unsigned ProdW = COORD_W + HALF_W + 1;
  localparam int unsigned PieceSplit = HALF_W / 2;
  localparam int unsigned PieceW = COORD_W + PieceSplit + 1;

  logic        [       15:0] center_q;
  logic        [  FIX_W-1:0] inv_focal_q;
  logic signed [COORD_W-1:0] offset_d;
  logic signed [COORD_W-1:0] offset_q;
  logic        [COORD_W-1:0] offset_inv_q;
  logic signed [ PieceW-1:0] piece_q      [2][2];
  logic signed [  ProdW-1:0] low_q;
  logic signed [  ProdW-1:0] high_q;
  logic signed [    ProdW:0] scaled;
  logic        [  FIX_W-1:0] camera_q;

  // a local copy of the frame constants keeps the multiplier fanout short
  always_ff @(posedge clk_i) begin
    center_q    <= center_i;
    inv_focal_q <= inv_focal_i;
  end

  // u = 16 X0 + 8 r - CX from the block center in half pixels
  // u is held twice, the copy for the high half complemented so that synthesis keeps both and
  // each drives the pieces of one half
  always_comb begin
    offset_d = $signed({1'b0, coord_i, 3'b000}) - $signed({1'b0, center_q});
  end

  always_ff @(posedge clk_i) begin
    offset_q     <= offset_d;
    offset_inv_q <= ~offset_d;
  end

  // u * INV_F in two halves, each from two pieces of its half of INV_F
  always_ff @(posedge clk_i) begin
    for (int half = 0; half < 2; half++) begin
      logic signed [COORD_W-1:0] offset;
      offset = (half == 0) ? offset_q : $signed(~offset_inv_q);
      for (int piece = 0; piece < 2; piece++) begin
        piece_q[half][piece] <= offset *
            $signed({1'b0, inv_focal_q[half*HALF_W+piece*PieceSplit+:PieceSplit]});
      end
    end
  end

  always_ff @(posedge clk_i) begin
    low_q  <= ProdW'(piece_q[0][0]) + (ProdW'(piece_q[0][1]) <<< PieceSplit);
    high_q <= ProdW'(piece_q[1][0]) + (ProdW'(piece_q[1][1]) <<< PieceSplit);
  end

  assign scaled = (ProdW + 1)'(high_q) + (ProdW + 1)'(low_q >>> HALF_W);

  always_ff @(posedge clk_i) begin
    camera_q <= sat_s24(64'(scaled));
  end

  assign camera_o = camera_q;

  // checks: the output is sat_s24((u INV_F) >> 12) with u = 8 coord - center (Camera in the
  // specification), of the coordinate and focal inverse of four edges before and the center of
  // five, the center being copied a stage earlier
  `include "ftb_assert.svh"
`ifndef FTB_NO_ASSERT
  logic   [     15:0] center_prev;
  logic               in_known;
  longint             offset;
  logic   [FIX_W-1:0] camera_ref;

  always @(posedge clk_i) begin
    center_prev <= center_i;
  end

  assign in_known   = !$isunknown({coord_i, center_prev, inv_focal_i});
  assign offset     = 8 * longint'(coord_i) - longint'(center_prev);
  assign camera_ref = sat_s24((offset * longint'(inv_focal_i)) >>> 12);
`endif
  `FTB_ASSERT_NORST(camera_of_coord, ##5 $past(in_known, 4) |-> camera_o == $past(camera_ref, 4))

endmodule
