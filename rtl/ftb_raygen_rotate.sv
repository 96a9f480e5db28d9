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

  // checks: low is c R[i][11:0] and high is c R[i][23:12], signed, so that low + 2^12 high is
  // c R[i], of the coordinate of three edges before and the rotation of four, the rotation being
  // copied a stage earlier. The axes are compared as one vector each, since Verilator mixes up
  // the past values of a generate loop's iterations.
  `include "ftb_assert.svh"
`ifndef FTB_NO_ASSERT
  logic   [2:0][FIX_W-1:0] rot_prev;
  logic                    in_known;
  longint                  coord;
  logic   [2:0][     63:0] low_ref;
  logic   [2:0][     63:0] high_ref;
  logic   [2:0][     63:0] low;
  logic   [2:0][     63:0] high;

  always_ff @(posedge clk_i) begin
    rot_prev <= rot_i;
  end

  assign in_known = !$isunknown({coord_i, rot_prev});
  assign coord    = longint'($signed(coord_i));

  for (genvar i = 0; i < 3; i++) begin : g_axis
    assign low_ref[i]  = coord * longint'(rot_prev[i][HALF_W-1:0]);
    assign high_ref[i] = coord * longint'($signed(rot_prev[i][FIX_W-1:HALF_W]));
    assign low[i]      = longint'($signed(low_o[i]));
    assign high[i]     = longint'($signed(high_o[i]));
  end
`endif
  `FTB_ASSERT_NORST(low_product, ##4 $past(in_known, 3) |-> low == $past(low_ref, 3))
  `FTB_ASSERT_NORST(high_product, ##4 $past(in_known, 3) |-> high == $past(high_ref, 3))

endmodule
