module tb_level_engine;
  import ftb_pkg::*;

  localparam int unsigned MaxPhases = 64;
  localparam int unsigned MaxTables = 4;
  localparam int unsigned MaxSamples = 1 << 14;
  localparam int unsigned PhaseWords = 7;
  localparam int unsigned ModeStream = 1;
  localparam int unsigned WatchdogCycles = 100_000;
  localparam int unsigned DrainCycles = 200;
  // the engine's stage-valid vector is connected to the low bits of this one
  localparam int unsigned MaxStages = 63;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #5 clk_i = ~clk_i;

  level_cfg_t cfg;
  logic [2:0][HASH_W-1:0] hash_k;
  logic in_valid;
  logic [2:0][FIX_W-1:0] pos;
  logic [MaxStages:1] valid_line;
  logic [MaxStages:0] stage_valid;
  logic [NUM_BANKS-1:0][BANK_ADDR_W-1:0] rd_addr;
  logic [NUM_BANKS-1:0][2*FP16_W-1:0] rd_data;
  logic [1:0][FP16_W-1:0] feat;

  ftb_level_engine u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg),
      .hash_k_i     (hash_k),
      .stage_valid_i(stage_valid),
      .pos_i        (pos),
      .rd_addr_o    (rd_addr),
      .rd_data_i    (rd_data),
      .feat_o       (feat)
  );

  // the sample enters with stage_valid[0] and moves one stage a cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_line <= '0;
    end else begin
      valid_line <= {valid_line[MaxStages-1:1], in_valid};
    end
  end
  assign stage_valid = {valid_line, in_valid};

  // feature banks, single-port RAMs without an output register as in the store: the
  // address of every cycle is answered in the next one, and the engine registers the data
  logic [AXI_DATA_W-1:0] tables[MaxTables * BANK_ENTRIES];
  int unsigned table_base = 0;
  logic [NUM_BANKS-1:0][BANK_ADDR_W-1:0] read_addr;

  always_ff @(posedge clk_i) begin
    read_addr <= rd_addr;
  end

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      rd_data[bank] = tables[table_base+read_addr[bank]][32*bank+:32];
    end
  end

  // test data from the generator
  logic [31:0] phase_words[1 + MaxPhases * PhaseWords];
  logic [3*FIX_W-1:0] samples[MaxSamples];
  logic [2*FP16_W-1:0] expect_feat[MaxSamples];

  int unsigned cycle = 0;
  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "watchdog: no end after %0d cycles", cycle);
    end
  end

  // scoreboard
  int unsigned last_stage;
  int unsigned in_flight[$];
  int unsigned sample_index;
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned outputs = 0;
  int unsigned phase_failed = 0;

  function automatic void fail(string message);
    failed++;
    phase_failed++;
    if (failed < 40) begin
      $error("%s", message);
    end
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni) begin
      int unsigned index;
      logic [2:0][FIX_W-1:0] sent;
      if (stage_valid[last_stage]) begin
        outputs++;
        if (in_flight.size() == 0) begin
          fail("output without a sample in flight");
        end else begin
          index = in_flight.pop_front();
          sent  = samples[index];
          if ($isunknown(feat) || feat !== expect_feat[index]) begin
            fail($sformatf(
                 "sample %0d at pos (%h, %h, %h): features %h %h, expected %h %h",
                 index,
                 sent[0],
                 sent[1],
                 sent[2],
                 feat[1],
                 feat[0],
                 expect_feat[index][31:16],
                 expect_feat[index][15:0]
                 ));
          end else begin
            passed++;
          end
        end
      end
      if (in_valid) begin
        in_flight.push_back(sample_index);
      end
    end
  end

  task automatic run_phase(int unsigned phase, int unsigned first);
    int unsigned base = 1 + phase * PhaseWords;
    int unsigned count = phase_words[base];
    int unsigned mode = phase_words[base+1];
    logic [31:0] level_word = phase_words[base+3];
    int unsigned waited = 0;

    cfg.res   = level_word[RES_W-1:0];
    cfg.int8  = level_word[LEVEL_INT8_BIT];
    cfg.dense = level_word[LEVEL_DENSE_BIT];
    cfg.scale = level_word[LEVEL_SCALE_LSB+:SCALE_W];
    for (int axis = 0; axis < 3; axis++) begin
      hash_k[axis] = HASH_W'(phase_words[base+4+axis]);
    end
    table_base   = phase_words[base+2] * BANK_ENTRIES;
    phase_failed = 0;
    repeat (2) @(posedge clk_i);

    for (int unsigned i = 0; i < count; i++) begin
      if (mode != ModeStream) begin
        while ($urandom_range(
            99
        ) < 30) begin
          in_valid <= 1'b0;
          @(posedge clk_i);
        end
      end
      in_valid <= 1'b1;
      pos <= samples[first+i];
      sample_index <= first + i;
      @(posedge clk_i);
    end
    in_valid <= 1'b0;
    pos <= 'x;

    while (in_flight.size() != 0) begin
      @(posedge clk_i);
      waited++;
      if (waited > DrainCycles) begin
        $fatal(1, "phase %0d: %0d samples missing", phase, in_flight.size());
      end
    end
    $display("phase %0d: res %0d dense %0d int8 %0d scale %h, %0d samples, %0d failed", phase,
             cfg.res, cfg.dense, cfg.int8, cfg.scale, count, phase_failed);
  endtask

  function automatic bit file_exists(string path);
    int fd = $fopen(path, "r");
    if (fd == 0) begin
      return 1'b0;
    end
    $fclose(fd);
    return 1'b1;
  endfunction

  string dir;
  int unsigned num_phases;
  int unsigned first = 0;

  initial begin
    in_valid = 1'b0;
    pos = '0;
    cfg = '0;
    hash_k = '0;
    last_stage = $bits(u_dut.stage_valid_i) - 1;
    if (!$value$plusargs("vectors=%s", dir)) begin
      $fatal(1, "no +vectors=DIR given");
    end
    if (!file_exists(
            {dir, "/le_tables.hex"}
        ) || !file_exists(
            {dir, "/le_phases.hex"}
        ) || !file_exists(
            {dir, "/le_samples.hex"}
        ) || !file_exists(
            {dir, "/le_expect.hex"}
        )) begin
      $fatal(1, "test vectors missing in %s", dir);
    end
    $readmemh({dir, "/le_tables.hex"}, tables);
    $readmemh({dir, "/le_phases.hex"}, phase_words);
    $readmemh({dir, "/le_samples.hex"}, samples);
    $readmemh({dir, "/le_expect.hex"}, expect_feat);
    num_phases = phase_words[0];
    if (num_phases == 0 || num_phases > MaxPhases) begin
      $fatal(1, "phase list unreadable");
    end
    if (last_stage == 0 || last_stage > MaxStages) begin
      $fatal(1, "stage-valid vector of %0d bits", last_stage + 1);
    end
    $display("level engine: output at stage %0d", last_stage);

    repeat (3) @(posedge clk_i);
    rst_ni <= 1'b1;
    @(posedge clk_i);

    for (int unsigned phase = 0; phase < num_phases; phase++) begin
      run_phase(phase, first);
      first += phase_words[1+phase*PhaseWords];
    end

    if (outputs != first) begin
      fail($sformatf("%0d outputs for %0d samples", outputs, first));
    end
    $display("tb_level_engine: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $error("tb_level_engine failed");
    end
    $finish;
  end

endmodule
