`include "ftb_assert.svh"

module ftb_fifo #(
    parameter  int unsigned Width  = 8,
    parameter  int unsigned Depth  = 4,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              in_valid_i,
    output logic              in_ready_o,
    input  logic [ Width-1:0] in_i,
    output logic              out_valid_o,
    input  logic              out_ready_i,
    output logic [ Width-1:0] out_o,
    output logic [CountW-1:0] count_o
);

  // short queues stay in flops whatever their width
  localparam bit UseRam = ((Depth * Width) > 4096) && (Depth >= 64);
  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;

  logic push;
  logic pop;

  assign push = in_valid_i && in_ready_o;
  assign pop  = out_valid_o && out_ready_i;

  if (!UseRam) begin : g_flops
    logic [Width-1:0] mem_q[Depth];
    logic [PtrW-1:0] rd_ptr_q;
    logic [PtrW-1:0] wr_ptr_q;
    logic [CountW-1:0] count_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_ptr_q <= '0;
        wr_ptr_q <= '0;
        count_q  <= '0;
      end else begin
        if (push) begin
          wr_ptr_q <= (32'(wr_ptr_q) == Depth - 1) ? '0 : wr_ptr_q + 1'b1;
        end
        if (pop) begin
          rd_ptr_q <= (32'(rd_ptr_q) == Depth - 1) ? '0 : rd_ptr_q + 1'b1;
        end
        count_q <= count_q + CountW'(push) - CountW'(pop);
      end
    end

    always_ff @(posedge clk_i) begin
      if (push) begin
        mem_q[wr_ptr_q] <= in_i;
      end
    end

    // a pointer never passes the last entry, but the read is a mux over the entries so that it
    // is defined for every pointer value, where an indexed read past the end would give any value
    always_comb begin
      out_o = mem_q[0];
      for (int unsigned entry = 1; entry < Depth; entry++) begin
        if (32'(rd_ptr_q) == entry) begin
          out_o = mem_q[entry];
        end
      end
    end

    assign in_ready_o  = 32'(count_q) < Depth;
    assign out_valid_o = count_q != '0;
    assign count_o     = count_q;
  end else begin : g_ram
    // the array sits behind a two-entry output buffer that hides the read latency
    localparam int unsigned BufDepth = 2;

    logic [PtrW-1:0] rd_ptr_q;
    logic [PtrW-1:0] wr_ptr_q;
    logic [CountW-1:0] stored_q;
    logic [CountW-1:0] count_q;
    logic read_q;
    logic ram_read;
    logic [Width-1:0] ram_rdata;
    logic [Width-1:0] buf_q[BufDepth];
    logic buf_rd_q;
    logic buf_wr_q;
    logic [1:0] buf_count_q;

    assign ram_read = (stored_q != '0) && ((32'(buf_count_q) + 32'(read_q) - 32'(pop)) < BufDepth);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_ptr_q    <= '0;
        wr_ptr_q    <= '0;
        stored_q    <= '0;
        count_q     <= '0;
        read_q      <= 1'b0;
        buf_rd_q    <= 1'b0;
        buf_wr_q    <= 1'b0;
        buf_count_q <= '0;
      end else begin
        if (push) begin
          wr_ptr_q <= (32'(wr_ptr_q) == Depth - 1) ? '0 : wr_ptr_q + 1'b1;
        end
        if (ram_read) begin
          rd_ptr_q <= (32'(rd_ptr_q) == Depth - 1) ? '0 : rd_ptr_q + 1'b1;
        end
        stored_q    <= stored_q + CountW'(push) - CountW'(ram_read);
        count_q     <= count_q + CountW'(push) - CountW'(pop);
        read_q      <= ram_read;
        buf_count_q <= buf_count_q + 2'(read_q) - 2'(pop);
        if (read_q) begin
          buf_wr_q <= ~buf_wr_q;
        end
        if (pop) begin
          buf_rd_q <= ~buf_rd_q;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (read_q) begin
        buf_q[buf_wr_q] <= ram_rdata;
      end
    end

    ftb_ram_1r1w #(
        .Depth(Depth),
        .Width(Width)
    ) u_ram (
        .clk_i  (clk_i),
        .re_i   (ram_read),
        .raddr_i(rd_ptr_q),
        .rdata_o(ram_rdata),
        .we_i   (push),
        .waddr_i(wr_ptr_q),
        .wdata_i(in_i)
    );

    assign in_ready_o  = 32'(count_q) < Depth;
    assign out_valid_o = buf_count_q != '0;
    assign out_o       = buf_q[buf_rd_q];
    assign count_o     = count_q;

    `FTB_ASSERT(buffer_bound, 32'(buf_count_q) <= BufDepth)
  end

  `FTB_ASSERT(count_bound, 32'(count_o) <= Depth)
  `FTB_ASSERT(no_push_when_full, in_valid_i && !in_ready_o |-> !push)
  `FTB_ASSERT_HS(out_stable, out_valid_o, out_ready_i, out_o)
  `FTB_ASSERT_KNOWN(out_valid_known, out_valid_o)

endmodule
