`include "ftb_assert.svh"

module tb_encoder;
  import ftb_pkg::*;

  localparam int unsigned MaxPhases = 8;
  localparam int unsigned MaxSamples = 1 << 14;
  localparam int unsigned TableWords = NUM_LEVELS * BANK_ENTRIES;
  localparam int unsigned PhaseWords = 4 + 3 + NUM_LEVELS + NUM_SLOTS / 32;
  localparam int unsigned WatchdogCycles = 400_000;
  localparam int unsigned DrainCycles = 2_000;
  localparam int unsigned ModeRandom = 0;
  localparam int unsigned ModeStream = 1;
  localparam int unsigned NoneMark = 16'hFFFF;
  // latency budget of the encoder within the transit path
  localparam int unsigned MaxDepth = 28;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;
  always #5 clk_i = ~clk_i;

  // a falling reset edge before the first clock, so that the store's write strobes are
  // known at the first edge the bank checks sample
  initial #1 rst_ni = 1'b0;

  // design under test and its feature store
  frame_cfg_t cfg;
  logic in_valid;
  logic in_ready;
  sample_t in_sample;
  logic [NUM_SLOTS-1:0] slot_dead;
  logic squash_valid;
  tag_t squash;
  logic feat_rd_en;
  feat_addr_t feat_rd_addr;
  feat_data_t feat_rd_data;
  logic out_valid;
  logic out_ready;
  enc_out_t out;
  logic perf_issue;
  logic feat_wr_valid;
  feat_wr_t feat_wr;

  ftb_encoder u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg),
      .in_valid_i    (in_valid),
      .in_ready_o    (in_ready),
      .in_i          (in_sample),
      .slot_dead_i   (slot_dead),
      .squash_valid_o(squash_valid),
      .squash_o      (squash),
      .feat_rd_en_o  (feat_rd_en),
      .feat_rd_addr_o(feat_rd_addr),
      .feat_rd_data_i(feat_rd_data),
      .out_valid_o   (out_valid),
      .out_ready_i   (out_ready),
      .out_o         (out),
      .perf_issue_o  (perf_issue)
  );

  ftb_feature_store u_store (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .rd_en_i   (feat_rd_en),
      .rd_addr_i (feat_rd_addr),
      .rd_data_o (feat_rd_data),
      .wr_valid_i(feat_wr_valid),
      .wr_i      (feat_wr)
  );

  // test data from the generator
  logic [AXI_DATA_W-1:0] tables[TableWords];
  logic [31:0] phase_words[1 + MaxPhases * PhaseWords];
  logic [135:0] samples[MaxSamples];
  logic [MLP_FEAT_W-1:0] expect_feat[MaxSamples];

  // watchdog
  int unsigned cycle = 0;
  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "watchdog: no end after %0d cycles", cycle);
    end
  end

  // scoreboard
  int unsigned live_queue[$];
  tag_t squash_queue[$];
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned outputs = 0;
  int unsigned squashes = 0;
  int unsigned issues = 0;
  int unsigned stalls = 0;
  int unsigned cover_level = NoneMark;
  int unsigned sample_base = 0;
  int unsigned sample_index;
  int unsigned first_issue_cycle = 0;
  int unsigned measured_depth = 0;
  bit measure = 1'b0;
  bit issue_last = 1'b0;
  bit [NUM_BANKS-1:0][BANK_ENTRIES-1:0] addr_seen;

  function automatic void fail(string message);
    failed++;
    if (failed < 30) begin
      $error("%s", message);
    end
  endfunction

  function automatic void pass();
    passed++;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      // samples in flight are lost in reset
      live_queue.delete();
      squash_queue.delete();
      issue_last = 1'b0;
    end else begin
      logic in_fire;
      logic dead;
      tag_t expected;
      int unsigned index;
      sample_t sent;

      in_fire = in_valid && in_ready;
      dead = slot_dead[in_sample.slot];

      // the issue strobe follows the handshake by one cycle
      if (perf_issue !== issue_last) begin
        fail($sformatf("perf_issue_o %b, expected %b", perf_issue, issue_last));
      end
      issue_last = in_fire && !dead;
      if (in_valid && !in_ready) begin
        stalls++;
      end

      if (in_fire) begin
        if (dead) begin
          squash_queue.push_back('{slot: in_sample.slot, idx: in_sample.idx});
        end else begin
          issues++;
          live_queue.push_back(sample_index);
          if (measure && measured_depth == 0 && first_issue_cycle == 0) begin
            first_issue_cycle = cycle;
          end
        end
      end

      if (measure && measured_depth == 0 && first_issue_cycle != 0 && out_valid) begin
        measured_depth = cycle - first_issue_cycle;
      end

      if (squash_valid) begin
        squashes++;
        if (squash_queue.size() == 0) begin
          fail($sformatf("unexpected squash %h", squash));
        end else begin
          expected = squash_queue.pop_front();
          if (squash !== expected) begin
            fail($sformatf("squash tag %h, expected %h", squash, expected));
          end else begin
            pass();
          end
        end
      end

      if (out_valid && out_ready) begin
        outputs++;
        if (live_queue.size() == 0) begin
          fail($sformatf("unexpected output tag %h", out.tag));
        end else begin
          index = live_queue.pop_front();
          sent  = samples[index][$bits(sample_t)-1:0];
          if (out.tag !== tag_t
'{slot: sent.slot, idx: sent.idx}
              || out.head !== sent.head || out.t !== sent.t || out.delta !== sent.delta) begin
            fail($sformatf(
                 "sample %0d: tag %h head %b t %h delta %h, expected %h %b %h %h",
                 index,
                 out.tag,
                 out.head,
                 out.t,
                 out.delta,
                 {
                   sent.slot, sent.idx
                 },
                 sent.head,
                 sent.t,
                 sent.delta
                 ));
          end else begin
            pass();
          end
          for (int j = 0; j < NUM_FEATURES; j++) begin
            if (out.feat[j] !== expect_feat[index][FP16_W*j+:FP16_W]) begin
              fail($sformatf(
                   "sample %0d feature %0d: got %h, expected %h",
                   index,
                   j,
                   out.feat[j],
                   expect_feat[index][FP16_W*j+:FP16_W]
                   ));
            end else begin
              pass();
            end
          end
        end
      end

      if (feat_rd_en && cover_level != NoneMark) begin
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          addr_seen[bank][feat_rd_addr[cover_level][bank]] = 1'b1;
        end
      end
    end
  end

  // output backpressure
  int unsigned ready_percent = 100;
  always @(posedge clk_i) begin
    out_ready <= ($urandom_range(99) < ready_percent);
  end

  task automatic load_tables();
    for (int unsigned word = 0; word < TableWords; word++) begin
      feat_wr_valid <= 1'b1;
      feat_wr.level <= LEVEL_W'(word / BANK_ENTRIES);
      feat_wr.index <= BANK_ADDR_W'(word % BANK_ENTRIES);
      feat_wr.data  <= tables[word];
      @(posedge clk_i);
    end
    feat_wr_valid <= 1'b0;
    @(posedge clk_i);
  endtask

  task automatic wait_drained();
    int unsigned waited = 0;
    while (live_queue.size() != 0 || squash_queue.size() != 0 || out_valid) begin
      @(posedge clk_i);
      waited++;
      if (waited > DrainCycles) begin
        $fatal(1, "outputs missing after %0d cycles: %0d samples, %0d squashes", waited,
               live_queue.size(), squash_queue.size());
      end
    end
    repeat (20) @(posedge clk_i);
  endtask

  task automatic pulse_reset(int unsigned phase);
    $display("phase %0d: reset with %0d samples in flight", phase, live_queue.size());
    if (live_queue.size() == 0 || !out_valid) begin
      fail("reset came with no traffic in flight");
    end
    in_valid <= 1'b0;
    rst_ni   <= 1'b0;
    repeat (3) @(posedge clk_i);
    rst_ni <= 1'b1;
    @(posedge clk_i);
  endtask

  task automatic run_phase(int unsigned phase);
    int unsigned base = 1 + phase * PhaseWords;
    int unsigned count = phase_words[base];
    int unsigned mode = phase_words[base+1];
    int unsigned reset_at = phase_words[base+2];
    int unsigned level_word;
    bit reset_done = 1'b0;

    cfg = '0;
    for (int axis = 0; axis < 3; axis++) begin
      cfg.hash_k[axis] = HASH_W'(phase_words[base+4+axis]);
    end
    for (int level = 0; level < NUM_LEVELS; level++) begin
      level_word = phase_words[base+7+level];
      cfg.level[level].res = level_word[RES_W-1:0];
      cfg.level[level].dense = level_word[16];
    end
    for (int word = 0; word < NUM_SLOTS / 32; word++) begin
      slot_dead[32*word+:32] = phase_words[base+7+NUM_LEVELS+word];
    end
    cover_level = phase_words[base+3];
    addr_seen = '0;
    stalls = 0;
    ready_percent = (mode == ModeStream) ? 100 : (phase == 3) ? 20 : 70;
    measure = mode == ModeStream;
    first_issue_cycle = 0;
    measured_depth = 0;
    repeat (4) @(posedge clk_i);

    for (int unsigned i = 0; i < count; i++) begin
      if (i == reset_at && !reset_done) begin
        reset_done = 1'b1;
        pulse_reset(phase);
      end
      if (mode == ModeRandom) begin
        while ($urandom_range(
            99
        ) < 20) begin
          in_valid <= 1'b0;
          @(posedge clk_i);
        end
      end
      in_valid <= 1'b1;
      in_sample <= samples[sample_base+i][$bits(sample_t)-1:0];
      sample_index <= sample_base + i;
      @(posedge clk_i);
      while (!in_ready) begin
        @(posedge clk_i);
      end
    end
    in_valid <= 1'b0;
    wait_drained();

    if (mode == ModeStream) begin
      if (stalls != 0) begin
        fail($sformatf("phase %0d: input stalled %0d cycles at full output rate", phase, stalls));
      end else begin
        pass();
      end
      $display("phase %0d: pipeline depth %0d cycles from input handshake to out_valid", phase,
               measured_depth);
      if (measured_depth == 0 || measured_depth > MaxDepth) begin
        fail($sformatf("pipeline depth %0d, budget %0d", measured_depth, MaxDepth));
      end
    end
    if (ready_percent < 50) begin
      $display("phase %0d: input held back by the credit limit for %0d cycles", phase, stalls);
      if (stalls == 0) begin
        fail("the output buffer never filled under backpressure");
      end else begin
        pass();
      end
    end
    if (cover_level != NoneMark) begin
      int unsigned missing = 0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        for (int addr = 0; addr < BANK_ENTRIES; addr++) begin
          missing += addr_seen[bank][addr] ? 0 : 1;
        end
      end
      $display("phase %0d: level %0d bank addresses never read: %0d", phase, cover_level, missing);
      if (missing != 0) begin
        fail("address coverage incomplete");
      end else begin
        pass();
      end
    end
    cover_level = NoneMark;
    $display("phase %0d: %0d samples, outputs %0d, squashes %0d", phase, count, outputs, squashes);
    sample_base += count;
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

  initial begin
    in_valid = 1'b0;
    in_sample = '0;
    feat_wr_valid = 1'b0;
    feat_wr = '0;
    slot_dead = '0;
    cfg = '0;
    if (!$value$plusargs("vectors=%s", dir)) begin
      $fatal(1, "no +vectors=DIR given");
    end
    foreach (tables[i]) begin
      tables[i] = '0;
    end
    if (!file_exists(
            {dir, "/enc_tables.hex"}
        ) || !file_exists(
            {dir, "/enc_phases.hex"}
        ) || !file_exists(
            {dir, "/enc_samples.hex"}
        ) || !file_exists(
            {dir, "/enc_expect.hex"}
        )) begin
      $fatal(1, "test vectors missing in %s", dir);
    end
    $readmemh({dir, "/enc_tables.hex"}, tables);
    $readmemh({dir, "/enc_phases.hex"}, phase_words);
    $readmemh({dir, "/enc_samples.hex"}, samples);
    $readmemh({dir, "/enc_expect.hex"}, expect_feat);
    num_phases = phase_words[0];
    if (num_phases == 0 || num_phases > MaxPhases) begin
      $fatal(1, "phase list unreadable");
    end

    repeat (3) @(posedge clk_i);
    rst_ni <= 1'b1;
    @(posedge clk_i);
    load_tables();

    for (int unsigned phase = 0; phase < num_phases; phase++) begin
      run_phase(phase);
    end

    if (outputs + squashes == 0) begin
      fail("no sample came out");
    end
    $display("tb_encoder: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $error("tb_encoder failed");
    end
    $finish;
  end

endmodule
