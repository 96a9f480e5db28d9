module ftb_raygen_row
  import ftb_pkg::*;
  import ftb_raygen_pkg::*;
(
    input  logic                                      clk_i,
    input  logic [PIXEL_W-1:0]                        pixel_y_i,
    input  logic [       15:0]                        cy_i,
    input  logic [  FIX_W-1:0]                        inv_fy_i,
    input  logic [        2:0][       1:0][FIX_W-1:0] rot_yz_i,
    output logic [        2:0][TERM_W-1:0]            row_term_o
);

  localparam int unsigned ProdW = COORD_W + HALF_W + 1;
  localparam int unsigned RotProdW = FIX_W + HALF_W + 1;
  localparam int unsigned PartW = 2 * HALF_W + 2;
  localparam int unsigned PieceSplit = HALF_W / 2;
  localparam int unsigned PieceW = HALF_W + PieceSplit + 2;

  logic        [        15:0]                 cy_q;
  logic        [   FIX_W-1:0]                 inv_fy_q;
  logic        [         2:0][1:0][FIX_W-1:0] rot_q;
  logic signed [ COORD_W-1:0]                 v_q;
  logic signed [   ProdW-1:0]                 vy_low_q;
  logic signed [   ProdW-1:0]                 vy_high_q;
  logic signed [     ProdW:0]                 yc_full;
  logic signed [   FIX_W-1:0]                 yc_q;
  logic signed [  PieceW-1:0]                 ry_piece_q[3] [4] [2];
  logic signed [   PartW-1:0]                 ry_part_q [3] [4];
  logic signed [RotProdW-1:0]                 ry_low_q  [3];
  logic signed [RotProdW-1:0]                 ry_high_q [3];
  logic signed [  TERM_W-1:0]                 row_term_q[3];

  // local copy of the frame constants
  always_ff @(posedge clk_i) begin
    cy_q     <= cy_i;
    inv_fy_q <= inv_fy_i;
    for (int i = 0; i < 3; i++) begin
      rot_q[i][0] <= rot_yz_i[i][0];
      rot_q[i][1] <= rot_yz_i[i][1];
    end
  end

  // v = 16 Y + 8 - CY
  always_ff @(posedge clk_i) begin
    v_q <= $signed({1'b0, pixel_y_i, 4'b1000}) - $signed({1'b0, cy_q});
  end

  // v * INV_FY in two halves
  always_ff @(posedge clk_i) begin
    vy_low_q  <= v_q * $signed({1'b0, inv_fy_q[HALF_W-1:0]});
    vy_high_q <= v_q * $signed({1'b0, inv_fy_q[FIX_W-1:HALF_W]});
  end

  assign yc_full = (ProdW + 1)'(vy_high_q) + (ProdW + 1)'(vy_low_q >>> HALF_W);

  always_ff @(posedge clk_i) begin
    yc_q <= sat_s24(64'(yc_full));
  end

  // R[i][1] yc in four parts, each from two pieces of the column half to keep the product
  // trees short under the fan-out of yc_q
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < 3; i++) begin
      for (int part = 0; part < 4; part++) begin
        logic signed [    HALF_W:0] yc_half;
        logic signed [PieceSplit:0] rot_low;
        logic signed [PieceSplit:0] rot_high;
        yc_half = ((part & 1) == 0) ?
            $signed({1'b0, yc_q[HALF_W-1:0]}) : (HALF_W + 1)'($signed(yc_q[FIX_W-1:HALF_W]));
        if (part < 2) begin
          rot_low  = $signed({1'b0, rot_q[i][0][PieceSplit-1:0]});
          rot_high = $signed({1'b0, rot_q[i][0][HALF_W-1:PieceSplit]});
        end else begin
          rot_low  = $signed({1'b0, rot_q[i][0][HALF_W+PieceSplit-1:HALF_W]});
          rot_high = (PieceSplit + 1)'($signed(rot_q[i][0][FIX_W-1:HALF_W+PieceSplit]));
        end
        ry_piece_q[i][part][0] <= yc_half * rot_low;
        ry_piece_q[i][part][1] <= yc_half * rot_high;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < 3; i++) begin
      for (int part = 0; part < 4; part++) begin
        ry_part_q[i][part] <= PartW'(ry_piece_q[i][part][0])
            + (PartW'(ry_piece_q[i][part][1]) <<< PieceSplit);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < 3; i++) begin
      ry_low_q[i]  <= RotProdW'(ry_part_q[i][0]) + (RotProdW'(ry_part_q[i][1]) <<< HALF_W);
      ry_high_q[i] <= RotProdW'(ry_part_q[i][2]) + (RotProdW'(ry_part_q[i][3]) <<< HALF_W);
    end
  end

  // plus R[i][2] zc with zc = 2^20
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < 3; i++) begin
      row_term_q[i] <= TERM_W'(ry_low_q[i]) + (TERM_W'(ry_high_q[i]) <<< HALF_W) +
          (TERM_W'($signed(rot_q[i][1])) <<< 20);
    end
  end

  always_comb begin
    for (int i = 0; i < 3; i++) begin
      row_term_o[i] = row_term_q[i];
    end
  end

endmodule
