`include "ftb_assert.svh"

module ftb_ram_1r1w #(
    parameter  int unsigned Depth     = 256,
    parameter  int unsigned Width     = 32,
    parameter  int unsigned OutputReg = 0,
    localparam int unsigned AddrW     = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i
);

  logic [Width-1:0] array_rdata;

`ifdef FTB_ASAP7_MACROS
  localparam bit UseMacro = (Depth * Width) > 4096;
`else
  localparam bit UseMacro = 1'b0;
`endif

  localparam int unsigned TileDepth = 128;
  localparam int unsigned TileWidth = 64;
  localparam int unsigned TileAddrW = 7;
  localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
  localparam int unsigned Cols = (Width + TileWidth - 1) / TileWidth;
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;

  if (UseMacro) begin : g_macro
    // padded to a power of two so that the row select never passes the end
    logic [(1<<RowW)-1:0][Cols*TileWidth-1:0] tile_rdata;
    logic [Cols*TileWidth-1:0] wdata_padded;
    logic [RowW-1:0] read_row;
    logic [RowW-1:0] write_row;
    logic [RowW-1:0] read_row_q;

    assign wdata_padded = {{(Cols * TileWidth - Width) {1'b0}}, wdata_i};
    if (Rows > 1) begin : g_rows
      assign read_row  = RowW'(raddr_i >> TileAddrW);
      assign write_row = RowW'(waddr_i >> TileAddrW);
    end else begin : g_row
      assign read_row  = '0;
      assign write_row = '0;
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        read_row_q <= read_row;
      end
    end

    for (genvar row = 0; row < Rows; row++) begin : g_row_tiles
      for (genvar col = 0; col < Cols; col++) begin : g_col_tiles
        fakeregfile_128x64 u_macro (
            .rclk     (clk_i),
            .ren_in   (re_i && (read_row == RowW'(row))),
            .raddr_in (TileAddrW'(raddr_i)),
            .rdata_out(tile_rdata[row][col*TileWidth+:TileWidth]),
            .wclk     (clk_i),
            .wen_in   (we_i && (write_row == RowW'(row))),
            .waddr_in (TileAddrW'(waddr_i)),
            .wdata_in (wdata_padded[col*TileWidth+:TileWidth]),
            .wmask_in ({TileWidth{1'b1}})
        );
      end
    end

    for (genvar row = Rows; row < (1 << RowW); row++) begin : g_spare_rows
      assign tile_rdata[row] = '0;
    end

    logic [Width-1:0] hold_q;
    logic read_q;
    always_ff @(posedge clk_i) begin
      read_q <= re_i;
      if (read_q) begin
        hold_q <= tile_rdata[read_row_q][Width-1:0];
      end
    end
    assign array_rdata = read_q ? tile_rdata[read_row_q][Width-1:0] : hold_q;
  end else begin : g_array
    logic [Width-1:0] mem[Depth];
    logic [Width-1:0] rdata_q;

    // read before write on a shared address
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_q <= mem[raddr_i];
      end
      if (we_i) begin
        mem[waddr_i] <= wdata_i;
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

`ifndef FTB_NO_ASSERT
  read_in_range :
  assert property (@(posedge clk_i) re_i |-> (32'(raddr_i) < Depth))
  else $error("%m: read address out of range");
  write_in_range :
  assert property (@(posedge clk_i) we_i |-> (32'(waddr_i) < Depth))
  else $error("%m: write address out of range");
  known_addr :
  assert property (@(posedge clk_i) (re_i |-> !$isunknown(
      raddr_i
  )) and(we_i |-> !$isunknown(
      waddr_i
  )))
  else $error("%m: address unknown");
`endif

  // read-during-write rule: a read returns the word as it stood before the edge of the read, a
  // write to the same address in that cycle landing after it (read before write), one cycle later
  // or two with OutputReg, and the read data holds until the next read. A model of the words
  // written since time zero gives the word; a word never written is not checked.
`ifndef FTB_NO_ASSERT
  localparam int unsigned Latency = 1 + OutputReg;

  logic [Depth-1:0] model_written;
  logic [Width-1:0] model_word    [Depth];
  logic             checked;
  logic [Width-1:0] expected;

  // a process apart from always_ff, so that the written flags start clear in any start state
  initial model_written = '0;

  always @(posedge clk_i) begin
    if (we_i && (32'(waddr_i) < Depth)) begin
      model_written[waddr_i] <= 1'b1;
      model_word[waddr_i]    <= wdata_i;
    end
  end

  assign checked  = re_i && (32'(raddr_i) < Depth) && model_written[raddr_i];
  assign expected = model_word[raddr_i];
`endif
  `FTB_ASSERT_NORST(read_before_write, checked |-> ##Latency rdata_o == $past(expected, Latency))
  `FTB_ASSERT_NORST(read_data_held, !re_i |-> ##Latency $stable(rdata_o))

endmodule
