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

endmodule
