module tb_fp16;
  import ftb_pkg::*;

  localparam int unsigned MaxVectors = 1 << 18;
  localparam int unsigned WatchdogCycles = 4 * MaxVectors;
  localparam int unsigned NumFixed = 4;

  logic clk_i = 1'b0;
  always #5 clk_i = ~clk_i;

  // binary operations
  logic [63:0] binary_vec[MaxVectors];
  logic [FP16_W-1:0] a;
  logic [FP16_W-1:0] b;
  logic [FP16_W-1:0] mul_y;
  logic [FP16_W-1:0] add_y;

  // both operations hold two registers, so each vector is driven on a falling edge and checked
  // two cycles later
  ftb_fp16_mul u_mul (
      .clk_i(clk_i),
      .en_i (2'b11),
      .a_i  (a),
      .b_i  (b),
      .y_o  (mul_y)
  );

  ftb_fp16_add u_add (
      .clk_i(clk_i),
      .en_i (2'b11),
      .a_i  (a),
      .b_i  (b),
      .y_o  (add_y)
  );

  // conversions, one instance per parameter set
  logic [47:0] fixed_vec[NumFixed][MaxVectors];
  logic [47:0] fixed_load[MaxVectors];
  logic [31:0] fixed_x;
  logic [NumFixed-1:0][FP16_W-1:0] fixed_y;

  ftb_fp16_from_fixed #(
      .InWidth(17),
      .Frac   (16)
  ) u_fixed_17_16 (
      .x_i(fixed_x[16:0]),
      .y_o(fixed_y[0])
  );

  ftb_fp16_from_fixed #(
      .InWidth(24),
      .Frac   (23)
  ) u_fixed_24_23 (
      .x_i(fixed_x[23:0]),
      .y_o(fixed_y[1])
  );

  ftb_fp16_from_fixed #(
      .InWidth(8),
      .Frac   (20)
  ) u_fixed_8_20 (
      .x_i(fixed_x[7:0]),
      .y_o(fixed_y[2])
  );

  ftb_fp16_from_fixed #(
      .InWidth(20),
      .Frac   (0)
  ) u_fixed_20_0 (
      .x_i(fixed_x[19:0]),
      .y_o(fixed_y[3])
  );

  // watchdog
  int unsigned cycles = 0;
  always @(posedge clk_i) begin
    cycles <= cycles + 1;
    if (cycles > WatchdogCycles) begin
      $fatal(1, "watchdog: no end after %0d cycles", cycles);
    end
  end

  int unsigned passed = 0;
  int unsigned failed = 0;

  task automatic check(string what, logic [31:0] x, logic [31:0] y, logic [FP16_W-1:0] got,
                       logic [FP16_W-1:0] expected);
    if (got !== expected) begin
      failed++;
      if (failed < 20) begin
        $error("%s %h %h: got %h, expected %h", what, x, y, got, expected);
      end
    end else begin
      passed++;
    end
  endtask

  string dir;
  int unsigned count;
  int fd;
  string files[5] = '{
      "fp16_binary.hex",
      "fp16_fixed_17_16.hex",
      "fp16_fixed_24_23.hex",
      "fp16_fixed_8_20.hex",
      "fp16_fixed_20_0.hex"
  };

  initial begin
    if (!$value$plusargs("vectors=%s", dir)) begin
      $fatal(1, "no +vectors=DIR given");
    end
    foreach (files[i]) begin
      fd = $fopen({dir, "/", files[i]}, "r");
      if (fd == 0) begin
        $fatal(1, "missing %s/%s", dir, files[i]);
      end
      $fclose(fd);
    end
    $readmemh({dir, "/fp16_binary.hex"}, binary_vec);
    // each set through a whole array, because Verilator reads no file into an array element
    for (int set = 0; set < NumFixed; set++) begin
      $readmemh({dir, "/", files[set+1]}, fixed_load);
      fixed_vec[set] = fixed_load;
    end

    count = binary_vec[0][31:0];
    if ($isunknown(binary_vec[0]) || count == 0 || count >= MaxVectors) begin
      $fatal(1, "binary vectors missing or unreadable");
    end
    @(negedge clk_i);
    for (int unsigned i = 1; i <= count + 1; i++) begin
      if (i <= count) begin
        {a, b} = binary_vec[i][63:32];
      end
      @(negedge clk_i);
      if (i > 1) begin
        check("mul", binary_vec[i-1][63:48], binary_vec[i-1][47:32], mul_y, binary_vec[i-1][31:16]);
        check("add", binary_vec[i-1][63:48], binary_vec[i-1][47:32], add_y, binary_vec[i-1][15:0]);
      end
    end
    $display("binary vectors: %0d", count);

    for (int unsigned set = 0; set < NumFixed; set++) begin
      count = fixed_vec[set][0][31:0];
      if ($isunknown(fixed_vec[set][0]) || count == 0 || count >= MaxVectors) begin
        $fatal(1, "conversion vectors %0d missing or unreadable", set);
      end
      for (int unsigned i = 1; i <= count; i++) begin
        fixed_x = fixed_vec[set][i][47:16];
        @(posedge clk_i);
        check($sformatf("from_fixed[%0d]", set), fixed_x, 0, fixed_y[set], fixed_vec[set][i][15:0]);
      end
      $display("conversion set %0d vectors: %0d", set, count);
    end

    $display("tb_fp16: %0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) begin
      $error("tb_fp16 failed");
    end else begin
      $display("PASS tb_fp16");
    end
    $finish;
  end

endmodule
