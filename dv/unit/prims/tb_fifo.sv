`timescale 1ns / 1ps

module tb_fifo;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #1 clk = ~clk;

  localparam int Items = 5000;

  // a flop queue and an array-backed queue
  for (genvar g = 0; g < 2; g++) begin : g_dut
    localparam int Depth = g ? 300 : 5;
    localparam int Width = g ? 20 : 16;
    logic in_valid, in_ready, out_valid, out_ready;
    logic [Width-1:0] in_data, out_data;
    logic [$clog2(Depth+1)-1:0] count;
    int sent = 0;
    int got = 0;
    int peak = 0;

    ftb_fifo #(
      .Width(Width),
      .Depth(Depth)
    ) u_fifo (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_i       (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_o      (out_data),
      .count_o    (count)
    );

    always @(posedge clk) begin
      if (rst_n) begin
        if (in_valid && in_ready) sent <= sent + 1;
        if (out_valid && out_ready) begin
          if (out_data !== Width'(got)) $error("queue %0d: read %0d, expected %0d", g, out_data, got);
          got <= got + 1;
        end
        if (count > peak) peak <= count;
        if (count > Depth) $error("queue %0d: count %0d above depth", g, count);
      end
    end

    // bursts of stalls on both sides so the queue fills and drains
    always @(negedge clk) begin
      int phase;
      phase = ($time / 2000) % 2;
      in_valid  = sent < Items && ($urandom % 3 != 0);
      in_data   = Width'(sent);
      out_ready = phase ? ($urandom % 8 == 0) : ($urandom % 4 != 0);
    end
  end

  initial begin
    #0.1 rst_n = 1'b0;
    #7 rst_n = 1'b1;
    repeat (60000) @(posedge clk);
    if (g_dut[0].got != Items || g_dut[1].got != Items) $error("items lost");
    else if (g_dut[0].peak != 5 || g_dut[1].peak != 300) $error("queues never filled");
    else $display("PASS tb_fifo");
    $finish;
  end

endmodule
