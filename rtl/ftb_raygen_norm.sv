module ftb_raygen_norm
  import ftb_pkg::*;
  import ftb_raygen_pkg::*;
(
    input  logic                  clk_i,
    input  logic [2:0][ DW_W-1:0] dw_i,
    output logic [2:0][FIX_W-1:0] dir_o,
    output logic                  zero_o
);

  localparam int unsigned SquareSplit = 13;
  localparam int unsigned SquarePartW = 2 * SquareSplit + 2;
  localparam int unsigned PieceSplit = 7;
  localparam int unsigned SquarePieceW = SquareSplit + PieceSplit + 2;
  localparam int unsigned ScaleSplit = 8;
  localparam int unsigned ScaleProdW = DW_W + ScaleSplit + 1;
  localparam int unsigned DwSplit = 13;
  localparam int unsigned ScalePartW = DwSplit + ScaleSplit + 2;
  localparam int unsigned NibbleSplit = ScaleSplit / 2;
  localparam int unsigned ScalePieceW = DwSplit + NibbleSplit + 2;
  localparam int unsigned ScaledW = DW_W + SEED_W;
  localparam int unsigned RsqrtLatency = 10;

  logic signed [    SquarePieceW-1:0]            sq_ll_piece_q[3] [2];
  logic signed [    SquarePieceW-1:0]            sq_lh_piece_q[3] [2];
  logic signed [    SquarePieceW-1:0]            sq_hh_piece_q[3] [2];
  logic signed [     SquarePartW-1:0]            sq_ll_q      [3];
  logic signed [     SquarePartW-1:0]            sq_lh_q      [3];
  logic signed [     SquarePartW-1:0]            sq_hh_q      [3];
  logic        [            N2_W-1:0]            sq_q         [3];
  logic        [            N2_W-1:0]            n2_q;
  logic                                          zero_q;
  logic        [          SEED_W-1:0]            y;
  logic        [        N2_EXP_W-2:0]            j;
  logic        [                 2:0][ DW_W-1:0] dw_late;
  logic signed [     ScalePieceW-1:0]            p_piece_q    [3] [4] [2];
  logic        [        N2_EXP_W-2:0]            piece_j_q;
  logic signed [      ScalePartW-1:0]            p_part_q     [3] [4];
  logic        [        N2_EXP_W-2:0]            part_j_q;
  logic signed [      ScaleProdW-1:0]            p_low_q      [3];
  logic signed [      ScaleProdW-1:0]            p_high_q     [3];
  logic signed [         ScaledW-1:0]            p_q          [3];
  logic        [        N2_EXP_W-2:0]            p_j_q;
  logic        [        N2_EXP_W-2:0]            sum_j_q;
  logic        [                 2:0][FIX_W-1:0] dir_q;

  // squares from the low and high parts of dw, dw^2 = ll + 2^14 lh + 2^26 hh, each part from two
  // pieces of its second factor to keep the product trees short under the fan-out of dw_i
  logic signed [       SquareSplit:0]            dw_low       [3];
  logic signed [DW_W-SquareSplit-1:0]            dw_high      [3];
  logic signed [        PieceSplit:0]            low_piece    [3] [2];
  logic signed [        PieceSplit:0]            high_piece   [3] [2];

  always_comb begin
    for (int i = 0; i < 3; i++) begin
      dw_low[i]        = $signed({1'b0, dw_i[i][SquareSplit-1:0]});
      dw_high[i]       = $signed(dw_i[i][DW_W-1:SquareSplit]);
      low_piece[i][0]  = $signed({1'b0, dw_i[i][PieceSplit-1:0]});
      low_piece[i][1]  = (PieceSplit + 1)'($signed({1'b0, dw_i[i][SquareSplit-1:PieceSplit]}));
      high_piece[i][0] = $signed({1'b0, dw_i[i][SquareSplit+PieceSplit-1:SquareSplit]});
      high_piece[i][1] = (PieceSplit + 1)'($signed(dw_i[i][DW_W-1:SquareSplit+PieceSplit]));
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < 3; i++) begin
      for (int piece = 0; piece < 2; piece++) begin
        sq_ll_piece_q[i][piece] <= dw_low[i] * low_piece[i][piece];
        sq_lh_piece_q[i][piece] <= dw_low[i] * high_piece[i][piece];
        sq_hh_piece_q[i][piece] <= dw_high[i] * high_piece[i][piece];
      end
    end
    zero_q <= dw_i == '0;
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < 3; i++) begin
      sq_ll_q[i] <= SquarePartW'(sq_ll_piece_q[i][0]) + (SquarePartW'(sq_ll_piece_q[i][1]) <<< PieceSplit);
      sq_lh_q[i] <= SquarePartW'(sq_lh_piece_q[i][0]) + (SquarePartW'(sq_lh_piece_q[i][1]) <<< PieceSplit);
      sq_hh_q[i] <= SquarePartW'(sq_hh_piece_q[i][0]) + (SquarePartW'(sq_hh_piece_q[i][1]) <<< PieceSplit);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < 3; i++) begin
      sq_q[i] <= N2_W'(sq_ll_q[i]) + (N2_W'(sq_lh_q[i]) << (SquareSplit + 1))
          + (N2_W'(sq_hh_q[i]) << (2 * SquareSplit));
    end
  end

  always_ff @(posedge clk_i) begin
    n2_q <= sq_q[0] + sq_q[1] + sq_q[2];
  end

  ftb_raygen_rsqrt u_rsqrt (
      .clk_i(clk_i),
      .n2_i (n2_q),
      .y_o  (y),
      .j_o  (j)
  );

  ftb_raygen_delay #(
      .Width(3 * DW_W),
      .Depth(4 + RsqrtLatency)
  ) u_dw_delay (
      .clk_i(clk_i),
      .in_i (dw_i),
      .out_o(dw_late)
  );

  // dw y in four parts, each from two nibbles of its byte of y to keep the product trees short
  // under the fan-out of y, then in two halves of y
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < 3; i++) begin
      for (int part = 0; part < 4; part++) begin
        logic signed [     DwSplit:0] dw_part;
        logic        [ScaleSplit-1:0] y_byte;
        dw_part = ((part & 1) == 0) ? $signed({1'b0, dw_late[i][DwSplit-1:0]}) :
            (DwSplit + 1)'($signed(dw_late[i][DW_W-1:DwSplit]));
        y_byte = (part < 2) ? y[ScaleSplit-1:0] : y[SEED_W-1:ScaleSplit];
        p_piece_q[i][part][0] <= dw_part * $signed({1'b0, y_byte[NibbleSplit-1:0]});
        p_piece_q[i][part][1] <= dw_part * $signed({1'b0, y_byte[ScaleSplit-1:NibbleSplit]});
      end
    end
    piece_j_q <= j;
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < 3; i++) begin
      for (int part = 0; part < 4; part++) begin
        p_part_q[i][part] <= ScalePartW'(p_piece_q[i][part][0])
            + (ScalePartW'(p_piece_q[i][part][1]) <<< NibbleSplit);
      end
    end
    part_j_q <= piece_j_q;
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < 3; i++) begin
      p_low_q[i]  <= ScaleProdW'(p_part_q[i][0]) + (ScaleProdW'(p_part_q[i][1]) <<< DwSplit);
      p_high_q[i] <= ScaleProdW'(p_part_q[i][2]) + (ScaleProdW'(p_part_q[i][3]) <<< DwSplit);
    end
    p_j_q <= part_j_q;
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < 3; i++) begin
      p_q[i] <= ScaledW'(p_low_q[i]) + (ScaledW'(p_high_q[i]) <<< ScaleSplit);
    end
    sum_j_q <= p_j_q;
  end

  // d = sat_s24(shift(dw y, 6 - j))
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < 3; i++) begin
      dir_q[i] <= sat_s24((64'(p_q[i]) <<< 6) >>> sum_j_q);
    end
  end

  ftb_raygen_delay #(
      .Width(1),
      .Depth(NORM_LATENCY - 1)
  ) u_zero_delay (
      .clk_i(clk_i),
      .in_i (zero_q),
      .out_o(zero_o)
  );

  assign dir_o = dir_q;

  // checks. n2 is the sum of the squares of the dw of four edges before, and each output d[i] is
  // sat_s24(shift(dw[i] y, 6 - j)) (Camera in the specification) of the y and j of five edges
  // before and the dw of 19, delayed in step with them. zero marks dw = 0, whose direction is
  // zero. Otherwise |d| lies within 2^-13 of one, |d|^2 within 2^32 of 2^44: the square root's
  // error against its m (2^-14.7), the truncation of m (2^-15) and of d (2^-22) give at most
  // 2^-13.9, and 2^-13.5 was the most seen over 300,000 random dw by the specification's
  // arithmetic. A dw beyond the camera's ranges, whose n2 would not fit its 52 bits, is not
  // checked. The axes are compared as one vector, since Verilator mixes up the past values of a
  // generate loop's iterations.
  `include "ftb_assert.svh"
`ifndef FTB_NO_ASSERT
  localparam longint Unit = 64'sd1 <<< 44;
  localparam longint Slack = 64'sd1 <<< 32;

  logic                    dw_known;
  logic                    dw_zero;
  logic                    dw_checked;
  logic                    scale_known;
  logic   [2:0][     63:0] dw;
  logic   [2:0][     63:0] dir;
  logic   [2:0][FIX_W-1:0] dir_ref;
  longint                  n2_ref;
  longint                  dir_square;

  for (genvar i = 0; i < 3; i++) begin : g_axis
    assign dw[i]      = longint'($signed(dw_i[i]));
    assign dir[i]     = longint'($signed(dir_o[i]));
    assign dir_ref[i] = sat_s24(((longint'($signed(dw_late[i])) * longint'(y)) <<< 6) >>> j);
  end

  assign dw_known    = !$isunknown(dw_i);
  assign dw_zero     = dw_i == '0;
  assign n2_ref      = longint'(dw[0]) ** 2 + longint'(dw[1]) ** 2 + longint'(dw[2]) ** 2;
  assign dw_checked  = dw_known && !dw_zero && (n2_ref < (64'sd1 <<< N2_W));
  assign dir_square  = longint'(dir[0]) ** 2 + longint'(dir[1]) ** 2 + longint'(dir[2]) ** 2;
  assign scale_known = !$isunknown({dw_late, y, j});
`endif
  `FTB_ASSERT_NORST(n2_of_dw, ##4 $past(dw_known, 4) |-> n2_q == N2_W'($past(n2_ref, 4)))
  `FTB_ASSERT_NORST(direction_of_scale, ##19 $past(scale_known, 5) |-> dir_o == $past(dir_ref, 5))
  `FTB_ASSERT_NORST(zero_of_dw, ##19 $past(dw_known, 19) |-> zero_o == $past(dw_zero, 19))
  `FTB_ASSERT_NORST(zero_direction, ##19 zero_o |-> dir_o == '0)
  `FTB_ASSERT_NORST(unit_direction, ##19 $past(dw_checked, 19)
                                    |-> dir_square inside {[Unit - Slack : Unit + Slack]})

endmodule
