module ftb_raygen_rotate
  import ftb_pkg::*;
  import ftb_raygen_pkg::*;
(
    input  logic                             clk_i,
    input  logic [FIX_W-1:0]                 coord_i,
    input  logic [      2:0][     FIX_W-1:0] rot_i,
    output logic [      2:0][ROT_PROD_W-1:0] low_o,
    output logic [      2:0][ROT_PROD_W-1:0] high_o
);

  localparam int unsigned PartW = 2 * HALF_W + 2;
  localparam int unsigned PieceSplit = HALF_W / 2;
  localparam int unsigned PieceW = HALF_W + PieceSplit + 2;

  logic        [           2:0][FIX_W-1:0] rot_q;
  logic signed [    PieceW-1:0]            piece_q[3] [4] [2];
  logic signed [     PartW-1:0]            part_q [3] [4];
  logic signed [ROT_PROD_W-1:0]            low_q  [3];
  logic signed [ROT_PROD_W-1:0]            high_q [3];

  // local copy of the rotation column
  always_ff @(posedge clk_i) begin
    rot_q <= rot_i;
  end

  // R[i] c in four parts, each from two pieces of the rotation half, to keep the product
  // trees short under the fan-out of the coordinate register
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < 3; i++) begin
      for (int part = 0; part < 4; part++) begin
        logic signed [    HALF_W:0] coord_half;
        logic signed [PieceSplit:0] rot_low;
        logic signed [PieceSplit:0] rot_high;
        coord_half = ((part & 1) == 0) ?
            $signed({1'b0, coord_i[HALF_W-1:0]}) : (HALF_W + 1)'($signed(coord_i[FIX_W-1:HALF_W]));
        if (part < 2) begin
          rot_low  = $signed({1'b0, rot_q[i][PieceSplit-1:0]});
          rot_high = $signed({1'b0, rot_q[i][HALF_W-1:PieceSplit]});
        end else begin
          rot_low  = $signed({1'b0, rot_q[i][HALF_W+PieceSplit-1:HALF_W]});
          rot_high = (PieceSplit + 1)'($signed(rot_q[i][FIX_W-1:HALF_W+PieceSplit]));
        end
        piece_q[i][part][0] <= coord_half * rot_low;
        piece_q[i][part][1] <= coord_half * rot_high;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < 3; i++) begin
      for (int part = 0; part < 4; part++) begin
        part_q[i][part] <= PartW'(piece_q[i][part][0]) + (PartW'(piece_q[i][part][1]) <<< PieceSplit);
      end
    end
  end

  // low and high halves of the rotation entry
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < 3; i++) begin
      low_q[i]  <= ROT_PROD_W'(part_q[i][0]) + (ROT_PROD_W'(part_q[i][1]) <<< HALF_W);
      high_q[i] <= ROT_PROD_W'(part_q[i][2]) + (ROT_PROD_W'(part_q[i][3]) <<< HALF_W);
    end
  end

  always_comb begin
    for (int i = 0; i < 3; i++) begin
      low_o[i]  = low_q[i];
      high_o[i] = high_q[i];
    end
  end

endmodule
