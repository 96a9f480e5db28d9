`include "ftb_assert.svh"

module ftb_ram_sp #(
    parameter  int unsigned Depth     = 256,
    parameter  int unsigned Width     = 32,
    parameter  int unsigned OutputReg = 0,
    localparam int unsigned AddrW     = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  logic [Width-1:0] array_rdata;

`ifdef FTB_ASAP7_MACROS
  localparam bit UseMacro = (Depth * Width) > 4096;
`else
  localparam bit UseMacro = 1'b0;
`endif

  // narrow arrays tile onto 2048x39 macros, wide ones onto 256x256
  localparam bit Narrow = Width <= 39;
  localparam int unsigned TileDepth = Narrow ? 2048 : 256;
  localparam int unsigned TileWidth = Narrow ? 39 : 256;
  localparam int unsigned TileAddrW = $clog2(TileDepth);
  localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
  localparam int unsigned Cols = (Width + TileWidth - 1) / TileWidth;
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;

  if (UseMacro) begin : g_macro
    // padded to a power of two so that the row select never passes the end
    logic [(1<<RowW)-1:0][Cols*TileWidth-1:0] tile_rdata;
    logic [Cols*TileWidth-1:0] wdata_padded;
    logic [RowW-1:0] row_sel;
    logic [RowW-1:0] row_q;
    logic [TileAddrW-1:0] tile_addr;

    assign wdata_padded = {{(Cols * TileWidth - Width) {1'b0}}, wdata_i};
    assign tile_addr = TileAddrW'(addr_i);
    if (Rows > 1) begin : g_rows
      assign row_sel = RowW'(addr_i >> TileAddrW);
    end else begin : g_row
      assign row_sel = '0;
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        row_q <= row_sel;
      end
    end

    for (genvar row = 0; row < Rows; row++) begin : g_row_tiles
      for (genvar col = 0; col < Cols; col++) begin : g_col_tiles
        logic [TileWidth-1:0] macro_rdata;
        logic macro_ce;

        assign macro_ce = req_i && (row_sel == RowW'(row));
        if (Narrow) begin : g_narrow
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (macro_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wdata_padded[col*TileWidth+:TileWidth]),
              .rd_out (macro_rdata)
          );
        end else begin : g_wide
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (macro_ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wdata_padded[col*TileWidth+:TileWidth]),
              .rd_out (macro_rdata)
          );
        end
        assign tile_rdata[row][col*TileWidth+:TileWidth] = macro_rdata;
      end
    end

    for (genvar row = Rows; row < (1 << RowW); row++) begin : g_spare_rows
      assign tile_rdata[row] = '0;
    end

    // macro outputs are held in a register because the macros do not keep them
    logic [Width-1:0] hold_q;
    logic read_q;
    always_ff @(posedge clk_i) begin
      read_q <= req_i && !we_i;
      if (read_q) begin
        hold_q <= tile_rdata[row_q][Width-1:0];
      end
    end
    assign array_rdata = read_q ? tile_rdata[row_q][Width-1:0] : hold_q;
  end else begin : g_array
    logic [Width-1:0] mem[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem[addr_i] <= wdata_i;
        end else begin
          rdata_q <= mem[addr_i];
        end
      end
    end
    assign array_rdata = rdata_q;
  end

  if (OutputReg != 0) begin : g_out_reg
    logic [Width-1:0] out_q;
    always_ff @(posedge clk_i) begin
      out_q <= array_rdata;
    end
    assign rdata_o = out_q;
  end else begin : g_out_comb
    assign rdata_o = array_rdata;
  end

  // port use
`ifndef FTB_NO_ASSERT
  in_range :
  assert property (@(posedge clk_i) req_i |-> (32'(addr_i) < Depth))
  else $error("%m: address out of range");
  known_addr :
  assert property (@(posedge clk_i) req_i |-> !$isunknown({we_i, addr_i}))
  else $error("%m: address or write enable unknown");
`endif

  // port rule: a cycle is a read or a write; a read returns the last word written to its address,
  // one cycle later or two with OutputReg, and the read data holds through writes and idle cycles
  // until the next read. A model of the words written since time zero gives the word; a word never
  // written is not checked.
`ifndef FTB_NO_ASSERT
  localparam int unsigned Latency = 1 + OutputReg;

  logic [Depth-1:0] model_written;
  logic [Width-1:0] model_word    [Depth];
  logic             checked;
  logic [Width-1:0] expected;

  // a process apart from always_ff, so that the written flags start clear in any start state
  initial model_written = '0;

  always @(posedge clk_i) begin
    if (req_i && we_i && (32'(addr_i) < Depth)) begin
      model_written[addr_i] <= 1'b1;
      model_word[addr_i]    <= wdata_i;
    end
  end

  assign checked  = req_i && !we_i && (32'(addr_i) < Depth) && model_written[addr_i];
  assign expected = model_word[addr_i];
`endif
  `FTB_ASSERT_NORST(read_of_last_write, checked |-> ##Latency rdata_o == $past(expected, Latency))
  `FTB_ASSERT_NORST(read_data_held, !(req_i && !we_i) |-> ##Latency $stable(rdata_o))

endmodule
