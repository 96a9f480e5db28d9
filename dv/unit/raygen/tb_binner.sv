module tb_binner;
  import ftb_pkg::*;

  localparam int unsigned Samples = 20_000;
  localparam int unsigned CycleLimit = 200_000;

  logic clk_i = 1'b0;
  logic rst_ni;

  always #1 clk_i = ~clk_i;

  logic    in_valid;
  logic    in_ready;
  sample_t in_sample;
  logic    out_valid;
  logic    out_ready;
  sample_t out_sample;

  ftb_binner dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_i       (in_sample),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_o      (out_sample)
  );

  sample_t sent[$];
  int unsigned pushed = 0;
  int unsigned popped = 0;
  int unsigned errors = 0;
  int unsigned in_pct = 100;
  int unsigned out_pct = 100;
  int unsigned cycle = 0;
  int unsigned limit = 0;
  logic in_taken = 1'b0;

  function automatic sample_t random_sample();
    sample_t s;
    s = {$urandom, $urandom, $urandom, $urandom, $urandom};
    return s;
  endfunction

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    in_taken <= rst_ni && in_valid && in_ready;
    if (rst_ni && in_valid && in_ready) begin
      sent.push_back(in_sample);
      pushed <= pushed + 1;
    end
    if (rst_ni && out_valid && out_ready) begin
      if (sent.size() == 0) begin
        errors <= errors + 1;
        $display("tb_binner: cycle %0d: sample out of nothing", cycle);
      end else if (out_sample !== sent.pop_front()) begin
        errors <= errors + 1;
        $display("tb_binner: cycle %0d: sample %0d differs", cycle, popped);
      end
      popped <= popped + 1;
    end
  end

  // producer holds its sample until taken
  always @(negedge clk_i) begin
    if (!rst_ni) begin
      in_valid <= 1'b0;
    end else if (!in_valid || in_taken) begin
      in_valid  <= (pushed < limit) && (($urandom % 100) < in_pct);
      in_sample <= random_sample();
    end
    out_ready <= ($urandom % 100) < out_pct;
  end

  initial begin
    rst_ni = 1'b0;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;

    // phases: full rate, slow consumer, slow producer, both random
    for (int phase = 0; phase < 4; phase++) begin
      int unsigned start;
      int unsigned target;
      in_pct  = (phase == 2) ? 30 : ((phase == 3) ? 60 : 100);
      out_pct = (phase == 1) ? 30 : ((phase == 3) ? 60 : 100);
      target  = (phase + 1) * Samples / 4;
      start   = cycle;
      limit   = target;
      while ((popped < target) && (cycle < CycleLimit)) begin
        @(negedge clk_i);
      end
      if (phase == 0 && (cycle - start > Samples / 4 + 8)) begin
        errors++;
        $display("tb_binner: %0d cycles for %0d samples at full rate", cycle - start, Samples / 4);
      end
    end
    if (cycle >= CycleLimit) begin
      $error("tb_binner: watchdog at %0d of %0d samples", popped, Samples);
    end
    $display("tb_binner: %0d samples, %0d errors", popped, errors);
    if (errors != 0 || popped != Samples) begin
      $error("tb_binner: FAILED");
    end else begin
      $display("tb_binner: PASSED");
    end
    $finish;
  end

endmodule
