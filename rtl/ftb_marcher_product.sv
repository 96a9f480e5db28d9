module ftb_marcher_product #(
    parameter  int unsigned XW     = 25,
    parameter  int unsigned YW     = 24,
    parameter  int unsigned LoW    = 12,
    parameter  int unsigned PieceW = 7,
    parameter  int unsigned Pieces = 4,
    localparam int unsigned HiW    = YW - LoW
) (
    input  logic              clk_i,
    input  logic [    XW-1:0] x_i,
    input  logic [    YW-1:0] y_i,
    output logic [XW+HiW-1:0] hi_o,
    output logic [XW+LoW-1:0] lo_o
);

  localparam int unsigned PaddedW = PieceW * Pieces;

  if (XW > PaddedW || LoW == 0 || LoW >= YW) begin : g_width_check
    $fatal(1, "x must fit the pieces and y must split into two parts");
  end

  logic [ Pieces-1:0][PieceW+HiW-1:0] part_hi_q;
  logic [ Pieces-1:0][PieceW+LoW-1:0] part_lo_q;
  logic [ XW+HiW-1:0]                 hi_q;
  logic [ XW+LoW-1:0]                 lo_q;
  logic [PaddedW-1:0]                 x_padded;

  // pieces of x times each part of y
  assign x_padded = PaddedW'(x_i);

  always_ff @(posedge clk_i) begin
    for (int piece = 0; piece < Pieces; piece++) begin
      part_hi_q[piece] <= x_padded[PieceW*piece+:PieceW] * y_i[YW-1:LoW];
      part_lo_q[piece] <= x_padded[PieceW*piece+:PieceW] * y_i[LoW-1:0];
    end
  end

  // pieces summed, top piece first
  always_ff @(posedge clk_i) begin
    logic [XW+HiW-1:0] hi_sum;
    logic [XW+LoW-1:0] lo_sum;
    hi_sum = '0;
    lo_sum = '0;
    for (int piece = Pieces - 1; piece >= 0; piece--) begin
      hi_sum = hi_sum + ((XW + HiW)'(part_hi_q[piece]) << (PieceW * piece));
      lo_sum = lo_sum + ((XW + LoW)'(part_lo_q[piece]) << (PieceW * piece));
    end
    hi_q <= hi_sum;
    lo_q <= lo_sum;
  end

  assign hi_o = hi_q;
  assign lo_o = lo_q;

  // checks: both parts are the whole products of the inputs of two edges before
  `include "ftb_assert.svh"
`ifndef FTB_NO_ASSERT
  logic              in_known;
  logic [XW+HiW-1:0] hi_ref;
  logic [XW+LoW-1:0] lo_ref;

  assign in_known = !$isunknown({x_i, y_i});
  assign hi_ref   = (XW + HiW)'(x_i) * (XW + HiW)'(y_i[YW-1:LoW]);
  assign lo_ref   = (XW + LoW)'(x_i) * (XW + LoW)'(y_i[LoW-1:0]);
`endif
  `FTB_ASSERT_NORST(hi_product, ##2 $past(in_known, 2) |-> hi_o == $past(hi_ref, 2))
  `FTB_ASSERT_NORST(lo_product, ##2 $past(in_known, 2) |-> lo_o == $past(lo_ref, 2))

endmodule
