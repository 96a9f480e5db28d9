`timescale 1ns / 1ps

module tb_ram;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  int errors = 0;

  // single port, narrow and wide, with and without output register
  for (genvar g = 0; g < 4; g++) begin : g_sp
    localparam int Depth = (g % 2) ? 1024 : 4096;
    localparam int Width = (g % 2) ? 256 : 32;
    localparam int Latency = 1 + g / 2;
    logic req, we;
    logic [$clog2(Depth)-1:0] addr;
    logic [Width-1:0] wdata, rdata;
    logic [Width-1:0] ref_mem[Depth];
    logic [Width-1:0] expect_q[$];
    logic [Latency:0] pending;

    ftb_ram_sp #(.Depth(Depth), .Width(Width), .OutputReg(g / 2)) u_ram (
      .clk_i  (clk),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
    );

    initial begin
      req = 1'b0;
      pending = '0;
      for (int i = 0; i < Depth; i++) ref_mem[i] = '0;
      @(negedge clk);
      for (int i = 0; i < Depth; i++) begin
        req = 1'b1;
        we = 1'b1;
        addr = i;
        wdata = '0;
        @(negedge clk);
      end
      for (int n = 0; n < 6000; n++) begin
        req = ($urandom % 4) != 0;
        we = ($urandom % 2) != 0;
        addr = $urandom % Depth;
        wdata = {Width / 32{$urandom}};
        @(negedge clk);
      end
      req = 1'b0;
    end

    always @(posedge clk) begin
      pending <= {pending[Latency-1:0], req === 1'b1 && we === 1'b0};
      if (req === 1'b1 && we === 1'b0) expect_q.push_back(ref_mem[addr]);
      if (req === 1'b1 && we === 1'b1) ref_mem[addr] <= wdata;
    end

    always @(negedge clk) begin
      if (pending[Latency-1]) begin
        logic [Width-1:0] want;
        want = expect_q.pop_front();
        if (rdata !== want) begin
          errors++;
          if (errors < 10) $error("sp %0d: read %h, expected %h", g, rdata, want);
        end
      end
    end
  end

  // one read one write, read before write on a shared address
  for (genvar g = 0; g < 2; g++) begin : g_tp
    localparam int Depth = g ? 512 : 256;
    localparam int Width = g ? 80 : 120;
    logic re, we;
    logic [$clog2(Depth)-1:0] raddr, waddr;
    logic [Width-1:0] wdata, rdata;
    logic [Width-1:0] ref_mem[Depth];
    logic [Width-1:0] want_q;
    logic check_q;

    ftb_ram_1r1w #(.Depth(Depth), .Width(Width)) u_ram (
      .clk_i  (clk),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata)
    );

    initial begin
      re = 1'b0;
      we = 1'b0;
      check_q = 1'b0;
      @(negedge clk);
      for (int i = 0; i < Depth; i++) begin
        we = 1'b1;
        waddr = i;
        wdata = '0;
        ref_mem[i] = '0;
        @(negedge clk);
      end
      for (int n = 0; n < 6000; n++) begin
        re = ($urandom % 3) != 0;
        we = ($urandom % 2) != 0;
        raddr = $urandom % Depth;
        waddr = ($urandom % 4 == 0) ? raddr : $urandom % Depth;
        wdata = {(Width + 31) / 32{$urandom}};
        @(negedge clk);
      end
      re = 1'b0;
      we = 1'b0;
    end

    always @(posedge clk) begin
      check_q <= re === 1'b1;
      if (re === 1'b1) want_q <= ref_mem[raddr];
      if (we === 1'b1) ref_mem[waddr] <= wdata;
    end

    always @(negedge clk) begin
      if (check_q && rdata !== want_q) begin
        errors++;
        if (errors < 10) $error("1r1w %0d: read %h, expected %h", g, rdata, want_q);
      end
    end
  end

  initial begin
    repeat (12000) @(posedge clk);
    if (errors != 0) $error("%0d RAM mismatches", errors);
    else $display("PASS tb_ram");
    $finish;
  end

endmodule
