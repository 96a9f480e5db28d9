module ftb_raygen_row
  import ftb_pkg::*;
  import ftb_raygen_pkg::*;
(
    input  logic                                           clk_i,
    input  logic [HALF_PIXEL_W-1:0]                        coord_y_i,
    input  logic [            15:0]                        cy_i,
    input  logic [       FIX_W-1:0]                        inv_fy_i,
    input  logic [             2:0][       1:0][FIX_W-1:0] rot_yz_i,
    output logic [             2:0][TERM_W-1:0]            row_term_o
);

  logic        [ FIX_W-1:0]                 yc;
  logic        [       2:0][     FIX_W-1:0] rot_y;
  logic        [       2:0][     FIX_W-1:0] rot_z_q;
  logic        [       2:0][ROT_PROD_W-1:0] rot_low;
  logic        [       2:0][ROT_PROD_W-1:0] rot_high;
  logic signed [TERM_W-1:0]                 row_term_q[3];

  always_comb begin
    for (int i = 0; i < 3; i++) begin
      rot_y[i] = rot_yz_i[i][0];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < 3; i++) begin
      rot_z_q[i] <= rot_yz_i[i][1];
    end
  end

  ftb_raygen_coord u_coord (
      .clk_i      (clk_i),
      .coord_i    (coord_y_i),
      .center_i   (cy_i),
      .inv_focal_i(inv_fy_i),
      .camera_o   (yc)
  );

  ftb_raygen_rotate u_rotate (
      .clk_i  (clk_i),
      .coord_i(yc),
      .rot_i  (rot_y),
      .low_o  (rot_low),
      .high_o (rot_high)
  );

  // plus R[i][2] zc with zc = 2^20
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < 3; i++) begin
      row_term_q[i] <= TERM_W'($signed(rot_low[i])) + (TERM_W'($signed(rot_high[i])) <<< HALF_W) +
          (TERM_W'($signed(rot_z_q[i])) <<< 20);
    end
  end

  always_comb begin
    for (int i = 0; i < 3; i++) begin
      row_term_o[i] = row_term_q[i];
    end
  end

  // checks: the row term is R[i][1] yc + 2^20 R[i][2], of the coordinate stage's yc of four
  // edges before, R[i][1] of five and R[i][2] of two. The axes are compared as one vector, since
  // the past values of a generate loop's iterations are mixed up by Verilator.
  `include "ftb_assert.svh"
`ifndef FTB_NO_ASSERT
  logic [2:0][FIX_W-1:0]       rot_y_prev;
  logic [2:0][     63:0]       y_term;
  logic [1:0][      2:0][63:0] y_line;
  logic                        y_known;
  logic                        z_known;
  logic [2:0][     63:0]       row_ref;
  logic [2:0][     63:0]       row;

  // R[i][1] as the coordinate stage takes it, and the y terms of the two edges before
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < 3; i++) begin
      rot_y_prev[i] <= rot_yz_i[i][0];
    end
    y_line <= {y_line[0], y_term};
  end

  assign y_known = !$isunknown({yc, rot_y_prev});
  assign z_known = !$isunknown(rot_yz_i);

  for (genvar i = 0; i < 3; i++) begin : g_axis
    assign y_term[i]  = longint'($signed(rot_y_prev[i])) * longint'($signed(yc));
    assign row_ref[i] = longint'(y_line[1][i]) + (longint'($signed(rot_yz_i[i][1])) <<< 20);
    assign row[i]     = longint'($signed(row_term_o[i]));
  end
`endif
  `FTB_ASSERT_NORST(row_of_terms, ##5 $past(y_known, 4) && $past(z_known, 2) |-> row == $past
                                  (row_ref, 2))

endmodule
