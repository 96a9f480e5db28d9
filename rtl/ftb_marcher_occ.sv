`include "ftb_assert.svh"

module ftb_marcher_occ
  import ftb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic    occ_wr_valid_i,
    input occ_wr_t occ_wr_i,

    input logic                  look_valid_i,
    input logic [2:0][FIX_W-1:0] look_pos_i,

    output logic occupied_o,
    output logic cell_empty_o,
    output logic block_empty_o
);

  localparam int unsigned CoarseDepth = SCENE_COARSE_BEATS;
  localparam int unsigned CoarseAddrW = $clog2(CoarseDepth);
  localparam int unsigned CellW = 4;
  localparam int unsigned FineW = 2;
  localparam int unsigned WordW = 64;

  // occupancy read, addressed straight from the clamped position
  logic [2:0][CellW-1:0] look_cell;
  logic [2:0][FineW-1:0] look_fine;
  logic coarse_write;
  logic fine_write;
  logic [AXI_DATA_W-1:0] coarse_rdata;
  logic [AXI_DATA_W-1:0] fine_rdata;

  for (genvar axis = 0; axis < 3; axis++) begin : g_cell
    assign look_cell[axis] = look_pos_i[axis][FIX_W-1-:CellW];
    assign look_fine[axis] = look_pos_i[axis][FIX_W-1-CellW-:FineW];
  end

  assign coarse_write = occ_wr_valid_i && !occ_wr_i.fine;
  assign fine_write   = occ_wr_valid_i && occ_wr_i.fine;

  // the scene load writes only while the lane is idle, so reads and writes never meet
  ftb_ram_sp #(
      .Depth(CoarseDepth),
      .Width(AXI_DATA_W)
  ) u_coarse_ram (
      .clk_i  (clk_i),
      .req_i  (coarse_write || look_valid_i),
      .we_i   (coarse_write),
      .addr_i (coarse_write ? occ_wr_i.addr[CoarseAddrW-1:0] : look_cell[2]),
      .wdata_i(occ_wr_i.data),
      .rdata_o(coarse_rdata)
  );

  ftb_ram_sp #(
      .Depth(SCENE_FINE_BEATS),
      .Width(AXI_DATA_W)
  ) u_fine_ram (
      .clk_i  (clk_i),
      .req_i  (fine_write || look_valid_i),
      .we_i   (fine_write),
      .addr_i (fine_write ? occ_wr_i.addr : {look_cell[2], look_cell[1], look_cell[0][CellW-1:2]}),
      .wdata_i(occ_wr_i.data),
      .rdata_o(fine_rdata)
  );

  // one bit per block of 4^3 coarse cells, kept as the OR of four coarse bits per row
  // written and combined over the four rows of a block when read
  localparam int unsigned BlockDim = COARSE_DIM / 4;
  logic [CoarseDepth-1:0][BlockDim*BlockDim-1:0] row_blocks_q;

  // scene data like the grid itself, so reset leaves it as the last load wrote it
  always_ff @(posedge clk_i) begin
    if (coarse_write) begin
      for (int by = 0; by < BlockDim; by++) begin
        for (int bx = 0; bx < BlockDim; bx++) begin
          logic any;
          any = 1'b0;
          for (int cy = 0; cy < 4; cy++) begin
            any |= |occ_wr_i.data[COARSE_DIM*(4*by+cy)+4*bx+:4];
          end
          row_blocks_q[occ_wr_i.addr[CoarseAddrW-1:0]][BlockDim*by+bx] <= any;
        end
      end
    end
  end

  logic look_block_used;

  always_comb begin
    logic [1:0] bz;
    logic [3:0] bxy;
    bz = look_cell[2][CellW-1:2];
    bxy = {look_cell[1][CellW-1:2], look_cell[0][CellW-1:2]};
    look_block_used = row_blocks_q[{bz, 2'd0}][bxy] || row_blocks_q[{bz, 2'd1}][bxy]
        || row_blocks_q[{bz, 2'd2}][bxy] || row_blocks_q[{bz, 2'd3}][bxy];
  end

  // bit select, one cycle after the lookup
  logic block_empty_q;
  logic [1:0][CellW-1:0] cell_q;
  logic [2:0][FineW-1:0] fine_q;

  always_ff @(posedge clk_i) begin
    block_empty_q <= !look_block_used;
    cell_q        <= look_cell[1:0];
    fine_q        <= look_fine;
  end

  logic [WordW-1:0] fine_word;
  logic coarse_bit;
  logic fine_bit;

  assign coarse_bit = coarse_rdata[{cell_q[1], cell_q[0]}];
  assign fine_word = fine_rdata[cell_q[0][1:0]*WordW+:WordW];
  assign fine_bit = fine_word[{fine_q[2], fine_q[1], fine_q[0]}];

  assign occupied_o = coarse_bit && fine_bit;
  assign cell_empty_o = !coarse_bit || (fine_word == '0);
  assign block_empty_o = block_empty_q;

  `FTB_ASSERT(write_no_read, occ_wr_valid_i |-> !look_valid_i)
  `FTB_ASSERT(coarse_range,
              occ_wr_valid_i && !occ_wr_i.fine |-> (32'(occ_wr_i.addr) < SCENE_COARSE_BEATS))

endmodule
