module ftb_raygen_camera
  import ftb_pkg::*;
  import ftb_raygen_pkg::*;
(
    input  logic                           clk_i,
    input  logic [PIXEL_W-1:0]             pixel_x_i,
    input  logic [       15:0]             cx_i,
    input  logic [  FIX_W-1:0]             inv_fx_i,
    input  logic [        2:0][ FIX_W-1:0] rot_col_i,
    input  logic [        2:0][TERM_W-1:0] row_term_i,
    output logic [        2:0][  DW_W-1:0] dw_o
);

  localparam int unsigned ProdW = COORD_W + HALF_W + 1;
  localparam int unsigned RotProdW = FIX_W + HALF_W + 1;
  localparam int unsigned PartW = 2 * HALF_W + 2;
  localparam int unsigned PieceSplit = HALF_W / 2;
  localparam int unsigned PieceW = HALF_W + PieceSplit + 2;

  logic        [        15:0]            cx_q;
  logic        [   FIX_W-1:0]            inv_fx_q;
  logic        [         2:0][FIX_W-1:0] rot_col_q;
  logic signed [ COORD_W-1:0]            u_q;
  logic signed [   ProdW-1:0]            ux_low_q;
  logic signed [   ProdW-1:0]            ux_high_q;
  logic signed [     ProdW:0]            xc_full;
  logic signed [   FIX_W-1:0]            xc_q;
  logic signed [  PieceW-1:0]            rx_piece_q[3] [4] [2];
  logic signed [   PartW-1:0]            rx_part_q [3] [4];
  logic signed [RotProdW-1:0]            rx_low_q  [3];
  logic signed [RotProdW-1:0]            rx_high_q [3];
  logic signed [  TERM_W-1:0]            x_term_q  [3];
  logic signed [    DW_W-1:0]            dw_q      [3];

  // a copy of the frame constants for each lane keeps the multiplier fanout local
  always_ff @(posedge clk_i) begin
    cx_q      <= cx_i;
    inv_fx_q  <= inv_fx_i;
    rot_col_q <= rot_col_i;
  end

  // u = 16 X + 8 - CX
  always_ff @(posedge clk_i) begin
    u_q <= $signed({1'b0, pixel_x_i, 4'b1000}) - $signed({1'b0, cx_q});
  end

  // u * INV_FX in two halves
  always_ff @(posedge clk_i) begin
    ux_low_q  <= u_q * $signed({1'b0, inv_fx_q[HALF_W-1:0]});
    ux_high_q <= u_q * $signed({1'b0, inv_fx_q[FIX_W-1:HALF_W]});
  end

  assign xc_full = (ProdW + 1)'(ux_high_q) + (ProdW + 1)'(ux_low_q >>> HALF_W);

  always_ff @(posedge clk_i) begin
    xc_q <= sat_s24(64'(xc_full));
  end

  // R[i][0] xc in four parts, each from two pieces of the column half to keep the product
  // trees short under the fan-out of xc_q
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < 3; i++) begin
      for (int part = 0; part < 4; part++) begin
        logic signed [    HALF_W:0] xc_half;
        logic signed [PieceSplit:0] rot_low;
        logic signed [PieceSplit:0] rot_high;
        xc_half = ((part & 1) == 0) ?
            $signed({1'b0, xc_q[HALF_W-1:0]}) : (HALF_W + 1)'($signed(xc_q[FIX_W-1:HALF_W]));
        if (part < 2) begin
          rot_low  = $signed({1'b0, rot_col_q[i][PieceSplit-1:0]});
          rot_high = $signed({1'b0, rot_col_q[i][HALF_W-1:PieceSplit]});
        end else begin
          rot_low  = $signed({1'b0, rot_col_q[i][HALF_W+PieceSplit-1:HALF_W]});
          rot_high = (PieceSplit + 1)'($signed(rot_col_q[i][FIX_W-1:HALF_W+PieceSplit]));
        end
        rx_piece_q[i][part][0] <= xc_half * rot_low;
        rx_piece_q[i][part][1] <= xc_half * rot_high;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < 3; i++) begin
      for (int part = 0; part < 4; part++) begin
        rx_part_q[i][part] <= PartW'(rx_piece_q[i][part][0])
            + (PartW'(rx_piece_q[i][part][1]) <<< PieceSplit);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < 3; i++) begin
      rx_low_q[i]  <= RotProdW'(rx_part_q[i][0]) + (RotProdW'(rx_part_q[i][1]) <<< HALF_W);
      rx_high_q[i] <= RotProdW'(rx_part_q[i][2]) + (RotProdW'(rx_part_q[i][3]) <<< HALF_W);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < 3; i++) begin
      x_term_q[i] <= TERM_W'(rx_low_q[i]) + (TERM_W'(rx_high_q[i]) <<< HALF_W);
    end
  end

  // dw = (x term + row term) >> 22, the row term coming from the shared row registers
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < 3; i++) begin
      dw_q[i] <= DW_W'((x_term_q[i] + $signed(row_term_i[i])) >>> 22);
    end
  end

  always_comb begin
    for (int i = 0; i < 3; i++) begin
      dw_o[i] = dw_q[i];
    end
  end

endmodule
