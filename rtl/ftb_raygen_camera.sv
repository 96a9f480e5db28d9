module ftb_raygen_camera
  import ftb_pkg::*;
  import ftb_raygen_pkg::*;
(
    input  logic                                clk_i,
    input  logic [HALF_PIXEL_W-1:0]             coord_x_i,
    input  logic [            15:0]             cx_i,
    input  logic [       FIX_W-1:0]             inv_fx_i,
    input  logic [             2:0][ FIX_W-1:0] rot_col_i,
    input  logic [             2:0][TERM_W-1:0] row_term_i,
    output logic [             2:0][  DW_W-1:0] dw_o
);

  logic        [ FIX_W-1:0]                 xc;
  logic        [       2:0][ROT_PROD_W-1:0] rot_low;
  logic        [       2:0][ROT_PROD_W-1:0] rot_high;
  logic signed [TERM_W-1:0]                 x_term_q [3];
  logic signed [  DW_W-1:0]                 dw_q     [3];

  // each lane keeps its own copies of the frame constants
  ftb_raygen_coord u_coord (
      .clk_i      (clk_i),
      .coord_i    (coord_x_i),
      .center_i   (cx_i),
      .inv_focal_i(inv_fx_i),
      .camera_o   (xc)
  );

  ftb_raygen_rotate u_rotate (
      .clk_i  (clk_i),
      .coord_i(xc),
      .rot_i  (rot_col_i),
      .low_o  (rot_low),
      .high_o (rot_high)
  );

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < 3; i++) begin
      x_term_q[i] <= TERM_W'($signed(rot_low[i])) + (TERM_W'($signed(rot_high[i])) <<< HALF_W);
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

  // checks: dw[i] = (R[i][0] xc + row term) >> 22, of the coordinate stage's xc of five edges
  // before, the rotation column of six and the row term of one. The axes are compared as one
  // vector, since Verilator mixes up the past values of a generate loop's iterations.
  `include "ftb_assert.svh"
`ifndef FTB_NO_ASSERT
  logic [2:0][FIX_W-1:0]       rot_prev;
  logic [2:0][     63:0]       term;
  logic [3:0][      2:0][63:0] term_line;
  logic                        term_known;
  logic                        row_known;
  logic [2:0][     63:0]       dw_ref;
  logic [2:0][     63:0]       dw;

  // the rotation column as the coordinate stage takes it, and the terms of the four edges before
  always_ff @(posedge clk_i) begin
    rot_prev  <= rot_col_i;
    term_line <= {term_line[2:0], term};
  end

  assign term_known = !$isunknown({xc, rot_prev});
  assign row_known  = !$isunknown(row_term_i);

  for (genvar i = 0; i < 3; i++) begin : g_axis
    assign term[i]   = longint'($signed(rot_prev[i])) * longint'($signed(xc));
    assign dw_ref[i] = (longint'(term_line[3][i]) + longint'($signed(row_term_i[i]))) >>> 22;
    assign dw[i]     = longint'($signed(dw_o[i]));
  end
`endif
  `FTB_ASSERT_NORST(dw_of_terms, ##6 $past(term_known, 5) && $past(row_known) |-> dw == $past
                                 (dw_ref))

endmodule
