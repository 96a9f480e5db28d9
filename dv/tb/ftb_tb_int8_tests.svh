// DQ_CTRL with a descriptor version in FORMAT
function automatic bit [31:0] dq_ctrl_value(bit [2:0] version, bit enable = 1'b1);
  return {28'd0, version, enable};
endfunction

class ftb_int8_tests extends ftb_fov_tests;

  function new(ftb_env env);
    super.new(env);
  endfunction

  task automatic dispatch(string name, output bit known);
    known = 1;
    case (name)
      "frame_int8_content": test_frame_int8_content();
      "frame_int8_mixed":   test_frame_int8_mixed();
      "int8_scale":         test_int8_scale();
      "queue_int8_scenes":  test_queue_int8_scenes();
      "queue_versions":     test_queue_versions();
      "queue_int8_race":    test_queue_int8_race();
      "reset_int8_frame":   test_reset_int8_frame();
      default:              super.dispatch(name, known);
    endcase
  endtask

  // level registers of a case

  function automatic bit [11:0] level_addr(int unsigned level);
    return REG_LEVEL_BASE + 12'(4 * level);
  endfunction

  function automatic bit [31:0] level_word(case_data c, int unsigned level);
    return c.reg_value(level_addr(level), level_reset_value(level));
  endfunction

  function automatic bit level_int8(bit [31:0] word);
    return word[LEVEL_INT8_BIT];
  endfunction

  function automatic bit [4:0] scale_exponent(bit [31:0] word);
    return word[31:27];
  endfunction

  function automatic bit [31:0] with_exponent(bit [31:0] word, bit [4:0] exponent);
    word[31:27] = exponent;
    return word;
  endfunction

  function automatic int unsigned int8_levels(case_data c);
    int unsigned count = 0;
    for (int l = 0; l < NUM_LEVELS; l++) if (level_int8(level_word(c, l))) count++;
    return count;
  endfunction

  function automatic void print_levels(case_data c);
    string text = "";
    for (int l = 0; l < NUM_LEVELS; l++) begin
      bit [31:0] word = level_word(c, l);
      text = {text, $sformatf(" %0d:%s s=%0d%s", l, level_int8(word) ? "INT8" : "FP16", word[11:0],
                              word[LEVEL_DENSE_BIT] ? " dense" : "")};
      if (level_int8(word)) text = {text, $sformatf(" scale 0x%04h", word[31:17])};
      if (l + 1 < NUM_LEVELS) text = {text, ","};
    end
    $display("case %s levels:%s", c.dir, text);
  endfunction

  // Two cases on one scene whose registers differ only in the INT8 and SCALE fields of the levels,
  // with images that differ, so that a frame shows which reading of the level words it took.
  function automatic void format_pair(case_data int8, case_data fp16);
    bit [11:0] addrs[$];
    int unsigned differ = 0;
    same_scene(int8, fp16);
    foreach (int8.reg_addr[i]) addrs.push_back(int8.reg_addr[i]);
    foreach (fp16.reg_addr[i]) addrs.push_back(fp16.reg_addr[i]);
    foreach (addrs[i]) begin
      bit level = addrs[i] >= REG_LEVEL_BASE && addrs[i] < REG_LEVEL_BASE + 12'(4 * NUM_LEVELS);
      bit [31:0] mask = level ? 32'h0001_0FFF : 32'hFFFF_FFFF;
      if ((int8.reg_value(addrs[i], 0) & mask) != (fp16.reg_value(addrs[i], 0) & mask))
        tb_fail($sformatf("test setup: cases %s and %s differ at 0x%03h besides the INT8 and SCALE fields", int8.dir,
                          fp16.dir, addrs[i]));
    end
    setup_check(int8_levels(int8) > 0 && int8_levels(fp16) == 0,
                $sformatf("case %s has no INT8 level or case %s has one", int8.dir, fp16.dir));
    setup_check(int8.tiles() == fp16.tiles(), "the two cases differ in size");
    foreach (int8.exp_rgba[i]) if (i < fp16.exp_rgba.size() && int8.exp_rgba[i] != fp16.exp_rgba[i]) differ++;
    $display("cases %s and %s: %0d color beats differ", int8.dir, fp16.dir, differ);
    setup_check(differ > 0, "the INT8 and FP16 readings of the levels give the same image");
  endfunction

  // every counter register, in the order of perf_addresses
  task automatic read_counters(ref bit [11:0] addrs[$], ref bit [31:0] values[$]);
    values.delete();
    foreach (addrs[i]) begin
      bit [31:0] value;
      env.apb.read(addrs[i], value);
      values.push_back(value);
    end
  endtask

  // frame_int8_content

  task automatic test_frame_int8_content();
    case_data c = get_case("CASE");
    if (c == null) return;
    print_levels(c);
    setup_check(int8_levels(c) == NUM_LEVELS, "not every level of the content case is INT8");
    env.prepare(c);
    render_counted(c, "int8_content frame", "int8_content");
    content_metrics("int8_content");
    env.metric("int8_content_rays", real'(env.perf["rays"]));
  endtask

  // frame_int8_mixed

  // INT8 entries at both ends of the range and at zero, and words whose high half differs from the low one
  function automatic void check_int8_entries(case_data c);
    int unsigned first = int'(SCENE_FEAT_OFFSET >> 5);
    int unsigned lowest = 0, highest = 0, zero = 0, split = 0;
    if (c.scene.size() < first + NUM_LEVELS * BANK_ENTRIES) begin
      setup_check(0, "the scene image has no feature tables");
      return;
    end
    for (int l = 0; l < NUM_LEVELS; l++) begin
      if (!level_int8(level_word(c, l))) continue;
      for (int i = 0; i < BANK_ENTRIES; i++) begin
        bit [255:0] beat = c.scene[first + BANK_ENTRIES * l + i];
        for (int b = 0; b < NUM_BANKS; b++) begin
          bit [31:0] word = beat[32*b+:32];
          if (word[31:16] != word[15:0]) split++;
          for (int k = 0; k < 4; k++) begin
            bit [7:0] q = word[8*k+:8];
            if (q == 8'h80) lowest++;
            if (q == 8'h7F) highest++;
            if (q == 8'h00) zero++;
          end
        end
      end
    end
    $display("case %s INT8 tables: %0d entries of -128, %0d of 127, %0d of 0, %0d words with differing halves", c.dir,
             lowest, highest, zero, split);
    setup_check(lowest > 0 && highest > 0 && zero > 0 && split > 0,
                "the INT8 tables lack entries of -128, 127 or 0, or words with differing halves");
  endfunction

  task automatic test_frame_int8_mixed();
    case_data c = get_case("CASE");
    bit alternating = 1, dense23 = 0, dense24 = 0;
    if (c == null) return;
    print_levels(c);
    for (int l = 0; l < NUM_LEVELS; l++) begin
      bit [31:0] word = level_word(c, l);
      if (l > 0 && level_int8(word) == level_int8(level_word(c, l - 1))) alternating = 0;
      if (word[LEVEL_DENSE_BIT] && word[11:0] == 23) dense23 = 1;
      if (word[LEVEL_DENSE_BIT] && word[11:0] == 24) dense24 = 1;
    end
    setup_check(alternating, "the levels do not alternate between INT8 and FP16");
    setup_check(dense23 && dense24, "no DENSE level at s = 23 and at s = 24");
    check_int8_entries(c);
    env.prepare(c);
    env.render(c, "frame of INT8 and FP16 levels in turn");
  endtask

  // int8_scale

  // A frame start refused with ERR_SCALE alone: no frame, no traffic, and the registers and counters
  // as they were. The level is written back afterwards.
  task automatic scale_refused(case_data c, int unsigned level, bit [31:0] value, string what);
    reg_spec_t regs[$];
    bit [11:0] counters[$];
    bit [31:0] regs_before[$], regs_after[$], counts_before[$], counts_after[$];
    bit [31:0] status;
    int unsigned reads = env.axi.ar_count, writes = env.axi.aw_count;
    longint unsigned handshakes = env.mlp.handshakes;
    reg_table(regs);
    perf_addresses(counters);
    env.apb.write(REG_IRQ_ENABLE, irq_bit(IRQ_ERR_SCALE));
    env.apb.write(level_addr(level), value);
    read_all(regs, regs_before);
    read_counters(counters, counts_before);

    env.apb.write(REG_CTRL, 32'h1);
    env.cycles(20);
    env.read_status(status);
    if (status != 32'hC) tb_fail($sformatf("%s: STATUS 0x%02h after the refused start, expected 0x0C", what, status));
    if (env.ctl.irq !== 1'b1) tb_fail($sformatf("%s: irq_o low with ERR_SCALE enabled", what));
    env.expect_irq(irq_bit(IRQ_ERR_SCALE), what);
    env.cycles(2);
    if (env.ctl.irq !== 1'b0) tb_fail($sformatf("%s: irq_o high after ERR_SCALE was cleared", what));

    read_all(regs, regs_after);
    read_counters(counters, counts_after);
    foreach (regs[i])
      if (regs_before[i] != regs_after[i])
        tb_fail($sformatf("%s: register 0x%03h moved from 0x%08h to 0x%08h", what, regs[i].addr, regs_before[i],
                          regs_after[i]));
    foreach (counters[i])
      if (counts_before[i] != counts_after[i])
        tb_fail($sformatf("%s: counter 0x%03h moved from %0d to %0d", what, counters[i], counts_before[i],
                          counts_after[i]));
    if (env.axi.ar_count != reads || env.axi.aw_count != writes || env.mlp.handshakes != handshakes)
      tb_fail($sformatf("%s: %0d reads, %0d writes and %0d MLP requests after the refused start", what,
                        env.axi.ar_count - reads, env.axi.aw_count - writes, env.mlp.handshakes - handshakes));
    env.apb.write(level_addr(level), level_word(c, level));
  endtask

  task automatic test_int8_scale();
    case_data c = get_case("CASE");
    bit [4:0] ends[2] = '{5'd0, 5'd31};
    int int8_level = -1, fp16_level = -1;
    bit low = 0, high = 0;
    int unsigned entry = 0;
    bit [31:0] bad, status;
    bit [11:0] origin = REG_POSE_BASE + 12'h0C;
    string what;
    if (c == null) return;
    print_levels(c);
    for (int l = 0; l < NUM_LEVELS; l++) begin
      bit [31:0] word = level_word(c, l);
      if (!level_int8(word)) fp16_level = l;
      else begin
        int8_level = l;
        if (scale_exponent(word) == 1) low = 1;
        if (scale_exponent(word) == 30) high = 1;
      end
    end
    setup_check(low && high, "no INT8 level at the smallest and at the largest normal scale exponent");
    setup_check(int8_level >= 0 && fp16_level >= 0, "the case lacks an INT8 or an FP16 level");
    if (int8_level < 0 || fp16_level < 0) return;
    void'(reg_frame(c, "frames from the registers"));
    env.prepare(c);
    env.render(c, "INT8 scales at the ends of the normal range");

    // ERR_START_BUSY comes first, and a scale written in a frame is checked at the next start
    what = "start with a bad scale during a frame";
    bad = with_exponent(level_word(c, int8_level), 5'd0);
    env.clear_surfaces(c);
    env.start_frame();
    env.cycles(50);
    env.apb.write(level_addr(int8_level), bad);
    env.apb.write(REG_CTRL, 32'h1);
    env.read_status(status);
    if (!status[STATUS_FRAME_BUSY]) tb_fail($sformatf("test setup: STATUS 0x%02h, the frame ended before the start", status));
    env.wait_frame(c, env.frame_timeout(c), irq_bit(IRQ_ERR_START_BUSY), what);
    void'(env.sb.compare(c, what));
    scale_refused(c, int8_level, bad, "start after a bad scale was written in a frame");

    // ERR_ORIGIN comes before ERR_SCALE
    env.apb.write(level_addr(int8_level), bad);
    env.apb.write(origin, 32'h0048_0000);
    env.apb.write(REG_CTRL, 32'h1);
    env.cycles(20);
    env.expect_irq(irq_bit(IRQ_ERR_ORIGIN), "origin out of range and a bad scale");
    env.apb.write(origin, c.reg_value(origin, 0));
    env.apb.write(level_addr(int8_level), level_word(c, int8_level));

    // an INT8 level whose exponent field is 0 or 31, with a zero and a nonzero mantissa
    foreach (ends[e])
      for (int m = 0; m < 2; m++) begin
        bit [31:0] value = with_exponent(level_word(c, int8_level), ends[e]);
        value[26:17] = m ? 10'($urandom_range(1023, 1)) : 10'd0;
        scale_refused(c, int8_level, value, $sformatf("INT8 level %0d with SCALE 0x%04h", int8_level, value[31:17]));
      end
    env.render(c, "frame after the refused starts");

    // the scale of an FP16 level is not checked
    foreach (ends[e]) begin
      bit [31:0] value = with_exponent(level_word(c, fp16_level), ends[e]);
      value[26:17] = 10'($urandom());
      env.apb.write(level_addr(fp16_level), value);
      env.render(c, $sformatf("FP16 level %0d with SCALE 0x%04h", fp16_level, value[31:17]));
    end
    env.apb.write(level_addr(fp16_level), level_word(c, fp16_level));

    // version 2 descriptors: a bad INT8 scale halts the queue at its entry with ERR_DESC_BAD alone
    setup_ring(entry);
    env.apb.write(REG_IRQ_ENABLE, IRQ_ALL);
    foreach (ends[e]) begin
      queued_frame prior = new_frame(c, "frame before", 0, 0, 1, DESC_VERSION_INT8);
      queued_frame faulty = new_frame(c, $sformatf("frame with INT8 level %0d at scale exponent %0d", int8_level, ends[e]),
                                      0, 0, 1, DESC_VERSION_INT8);
      queued_frame after = new_frame(c, "frame after", 0, 0, 1, DESC_VERSION_INT8);
      bit fix = (e == 0);
      what = $sformatf("version 2 descriptor with INT8 level %0d at scale exponent %0d", int8_level, ends[e]);
      faulty.words[48+int8_level][31:27] = ends[e];
      put(prior, entry);
      put(faulty, next_entry(entry));
      put(after, next_entry(entry, 2));

      watch_begin();
      env.apb.write(REG_DQ_CTRL, dq_ctrl_value(DESC_VERSION_INT8));
      env.apb.write(REG_DQ_PROD, next_entry(entry, 3));
      watch(faulty.entry, irq_bit(IRQ_FRAME_DONE) | irq_bit(IRQ_ERR_DESC_BAD), 1,
            queue_timeout(0, 0) + env.frame_timeout(c), what);
      settle(3000, irq_bit(IRQ_FRAME_DONE) | irq_bit(IRQ_ERR_DESC_BAD), what);
      expect_count(IRQ_FRAME_DONE, 1, what);
      check_halt(faulty.entry, what);
      void'(check_frame(prior, what));
      check_not_started(faulty, what);
      check_not_started(after, what);
      expect_status(32'h4C, '1, {what, ": STATUS at the halt"});

      // restart by fixing the entry in memory or stepping DQ_CONS past it
      disable_queue(what);
      if (fix) begin
        build_desc(faulty);
        put(faulty, faulty.entry);
      end else begin
        env.apb.write(REG_DQ_CONS, next_entry(faulty.entry));
      end
      watch_begin();
      env.apb.write(REG_DQ_CTRL, dq_ctrl_value(DESC_VERSION_INT8));
      watch(next_entry(entry, 3), irq_bit(IRQ_FRAME_DONE) | irq_bit(IRQ_QUEUE_EMPTY), 0,
            queue_timeout(0, 0) + 2 * env.frame_timeout(c), {what, ", restarted"});
      wait_engine_idle(what);
      settle(300, irq_bit(IRQ_FRAME_DONE) | irq_bit(IRQ_QUEUE_EMPTY), {what, ", restarted"});
      expect_count(IRQ_FRAME_DONE, fix ? 2 : 1, {what, ", restarted"});
      if (fix) void'(check_frame(faulty, {what, ", fixed"}));
      else check_not_started(faulty, {what, ", skipped"});
      void'(check_frame(after, {what, ", restarted"}));
      env.apb.write(REG_DQ_CTRL, 0);
      entry = next_entry(entry, 3);
    end

    // an FP16 level of a version 2 descriptor takes any scale
    begin
      queued_frame f[$];
      foreach (ends[e]) begin
        queued_frame g = new_frame(c, $sformatf("version 2 frame with FP16 level %0d at scale exponent %0d", fp16_level,
                                                ends[e]), 0, 0, 1, DESC_VERSION_INT8);
        g.words[48+fp16_level][31:27] = ends[e];
        f.push_back(g);
      end
      run_ring(f, entry, dq_ctrl_value(DESC_VERSION_INT8), "FP16 levels with unchecked scales in version 2 descriptors");
    end
    check_no_stray("INT8 scale checks");
  endtask

  // queue_int8_scenes

  // One ring at version 2 that loads an FP16 scene for its first frame and an INT8 scene for the
  // next two. The INT8 scene is loaded through CTRL first, so the FP16 load replaces it.
  task automatic test_queue_int8_scenes();
    case_data fp16 = get_case("CASE");
    case_data int8 = get_case("CASE_B");
    queued_frame f[3];
    int unsigned first = 6;
    bit [31:0] all_done = irq_bit(IRQ_FRAME_DONE) | irq_bit(IRQ_SCENE_DONE) | irq_bit(IRQ_QUEUE_EMPTY);
    int unsigned log_before, count_fp16, count_int8;
    longint first_fp16, last_fp16, first_int8, last_int8;
    string what = "ring loading an FP16 and an INT8 scene";
    if (fp16 == null || int8 == null) return;
    print_levels(fp16);
    print_levels(int8);
    setup_check(int8_levels(fp16) == 0 && int8_levels(int8) > 0, "the first case is not FP16 or the second not INT8");
    env.axi.set_timing("quick");
    prepare_queue(int8, first);
    place_scene(fp16, SCENE_B_BASE);
    place_scene(int8, SCENE_C_BASE);

    f[0] = new_frame(fp16, "FP16 frame loading its scene", 1, SCENE_B_BASE, 1, DESC_VERSION_INT8);
    f[1] = new_frame(int8, "INT8 frame loading its scene", 1, SCENE_C_BASE, 1, DESC_VERSION_INT8);
    f[2] = new_frame(int8, "second INT8 frame", 0, 0, 0, DESC_VERSION_INT8);
    foreach (f[i]) put(f[i], next_entry(first, i));
    log_before = env.axi.read_log.size();

    watch_begin();
    env.apb.write(REG_DQ_CTRL, dq_ctrl_value(DESC_VERSION_INT8));
    env.apb.write(REG_DQ_PROD, next_entry(first, 3));
    watch(next_entry(first, 3), all_done, 0, queue_timeout(0, 3, 2), what);
    wait_engine_idle(what);
    settle(500, all_done, what);
    expect_count(IRQ_FRAME_DONE, 3, what);
    expect_count(IRQ_SCENE_DONE, 2, what);
    expect_count(IRQ_QUEUE_EMPTY, 1, what);
    foreach (f[i]) void'(check_frame(f[i], what));
    check_last_counts(f[2], what);

    scene_reads_at(SCENE_B_BASE, fp16.scene_beats, log_before, count_fp16, first_fp16, last_fp16);
    scene_reads_at(SCENE_C_BASE, int8.scene_beats, log_before, count_int8, first_int8, last_int8);
    if (count_fp16 != LOAD_BURSTS || count_int8 != LOAD_BURSTS)
      tb_fail($sformatf("%s: %0d read bursts of the FP16 scene and %0d of the INT8 scene, %0d each expected", what,
                        count_fp16, count_int8, LOAD_BURSTS));
    if (first_int8 >= 0 && first_int8 <= last_b_of(f[0]))
      tb_fail($sformatf("%s: the INT8 scene was read at %0d, before the FP16 frame was done at %0d", what, first_int8,
                        last_b_of(f[0])));
    expect_status(32'h2C, '1, {what, ": STATUS after the ring"});
    env.apb.write(REG_DQ_CTRL, 0);
    check_no_stray("FP16 and INT8 scenes in one ring");
  endtask

  // queue_versions

  // Random hint words with READ and WRITE set, aligned surfaces in the first frame and a misaligned
  // one in the second, so a frame below version 3 that took them would read hints or be refused.
  function automatic void ignored_hint_words(queued_frame g, int unsigned k);
    g.words[5][1:0] = 2'b11;
    if (k == 0) begin
      g.words[14][11:0] = 0;
      g.words[43][11:0] = 0;
    end else begin
      g.words[14][0] = 1'b1;
    end
  endfunction

  // hint words that a version 3 frame reads without effect on its image, ALPHA_FLOOR kept at 0
  function automatic void neutral_hint_words(queued_frame g);
    g.words[5] = $urandom() & ~32'h3;
    g.words[6] = $urandom();
    g.words[7] = $urandom() & ~32'h003F_FFFF;
    g.words[14] = {20'($urandom()), 12'h0};
    g.words[15] = $urandom();
    g.words[43] = {20'($urandom()), 12'h0};
    g.words[47] = $urandom();
  endfunction

  // A ring at one descriptor version. No frame may read or write hints, because below version 3
  // the hint words are ignored and at version 3 they hold READ and WRITE clear.
  task automatic run_versions_ring(queued_frame f[$], int unsigned first, bit [2:0] version, string what);
    int unsigned last = next_entry(first, f.size());
    int unsigned reads = env.axi.read_log.size();
    int unsigned hint_reads = 0;
    bit [31:0] hinted, skipped;
    foreach (f[k]) put(f[k], next_entry(first, k));
    guard_frames(f);
    watch_begin();
    env.apb.write(REG_DQ_CTRL, dq_ctrl_value(version));
    env.apb.write(REG_DQ_PROD, last);
    watch(last, irq_bit(IRQ_FRAME_DONE) | irq_bit(IRQ_QUEUE_EMPTY), 0,
          queue_timeout(0, 0) + f.size() * env.frame_timeout(f[0].c), what);
    wait_engine_idle(what);
    settle(500, irq_bit(IRQ_FRAME_DONE) | irq_bit(IRQ_QUEUE_EMPTY), what);
    expect_count(IRQ_FRAME_DONE, f.size(), what);
    expect_count(IRQ_QUEUE_EMPTY, 1, what);
    foreach (f[k]) void'(check_frame(f[k], what));
    check_last_counts(f[f.size()-1], what);

    for (int i = reads; i < env.axi.read_log.size(); i++) if (env.axi.read_log[i].id == AXI_ID_HINT) hint_reads++;
    if (hint_reads != 0) tb_fail($sformatf("%s: %0d hint read bursts", what, hint_reads));
    env.apb.read(REG_PERF_HINTED, hinted);
    env.apb.read(REG_PERF_HINT_SKIPPED, skipped);
    if (hinted != 0 || skipped != 0)
      tb_fail($sformatf("%s: PERF_HINTED %0d and PERF_HINT_SKIPPED %0d without hints", what, hinted, skipped));
    env.apb.write(REG_DQ_CTRL, 0);
  endtask

  // Rings at versions 0 to 3 of descriptors written from the INT8 case. Every word and bit that a
  // version ignores is random, the INT8 and SCALE fields below version 2 and the hint words below
  // version 3 included, so frames below version 2 render as the FP16 case. At version 3 the hint
  // words hold READ and WRITE clear with the other hint fields random, which leaves the image as
  // it is.
  task automatic test_queue_versions();
    case_data int8 = get_case("CASE");
    case_data fp16 = get_case("CASE_B");
    int unsigned entry = 2;
    if (int8 == null || fp16 == null) return;
    print_levels(int8);
    format_pair(int8, fp16);
    setup_check(!map_of(int8).enable, "the INT8 case is foveated");
    prepare_queue(int8, entry);
    for (int version = 0; version <= DESC_VERSION_HINT; version++) begin
      queued_frame f[$];
      for (int k = 0; k < 2; k++) begin
        queued_frame g = new_frame(int8, $sformatf("frame %0d at version %0d", k, version), 0, 0, 1, 3'(version),
                                   1'($urandom()));
        for (int l = 0; l < NUM_LEVELS; l++)
          if (version < DESC_VERSION_INT8 || !g.words[48+l][LEVEL_INT8_BIT]) begin
            if (version < DESC_VERSION_INT8) g.words[48+l][LEVEL_INT8_BIT] = 1'($urandom());
            g.words[48+l][31:17] = 15'($urandom());
          end
        if (version < DESC_VERSION_INT8) g.c = fp16;
        if (version == DESC_VERSION_HINT) neutral_hint_words(g);
        else ignored_hint_words(g, k);
        f.push_back(g);
      end
      run_versions_ring(f, entry, 3'(version), $sformatf("ring at version %0d", version));
      entry = next_entry(entry, 2);
    end
    check_no_stray("descriptor versions");
  endtask

  // queue_int8_race

  // DQ_CTRL.FORMAT moved between 1 and 2 by a write completing one cycle before, in and one cycle
  // after the accept cycle of the first of two queued frames, placed as in queue_format_race. The
  // descriptors hold the INT8 case, so a frame renders as the FP16 case at version 1. Then a LEVEL
  // register is written in the same cycles at each version, which no queued frame may take. Its
  // value has another resolution and, with INT8 set, a scale exponent field of 0, and a frame
  // started from the registers afterwards must be refused with ERR_SCALE.
  task automatic test_queue_int8_race();
    case_data int8 = get_case("CASE");
    case_data fp16 = get_case("CASE_B");
    int offsets[3] = '{-1, 0, 1};
    bit [1:0] versions[2] = '{DESC_VERSION_INT8, DESC_VERSION_FOV};
    int unsigned entry = 0;
    int unsigned ctrl_wait, level_wait;
    int level = -1;
    bit [31:0] old_word, raced_word;
    if (int8 == null || fp16 == null) return;
    print_levels(int8);
    format_pair(int8, fp16);
    setup_check(!map_of(int8).enable, "the INT8 case is foveated");
    // the lowest INT8 level, whose change of resolution alters the image in both readings
    for (int l = NUM_LEVELS - 1; l >= 0; l--) if (level_int8(level_word(int8, l))) level = l;
    if (level < 0) return;
    old_word = level_word(int8, level);
    raced_word = with_exponent(old_word, 5'd0);
    raced_word[LEVEL_INT8_BIT] = 1'b1;
    raced_word[11:0] = (old_word[11:0] > 12'd100) ? old_word[11:0] - 12'd37 : old_word[11:0] + 12'd37;

    frames.delete();
    env.axi.clear_write_log();
    prepare_queue(int8, entry);
    write_timing(REG_DQ_CTRL, 32'h0, ctrl_wait);
    write_timing(level_addr(level), old_word, level_wait);
    measure_counter_offset(int8);
    fixed_fetch_pace(1);
    env.apb.write(REG_DQ_CTRL, dq_ctrl_value(DESC_VERSION_INT8));
    measure_start_latency(new_frame(int8, "frame for the timing", 0, 0, 1, DESC_VERSION_INT8), entry);
    setup_check(start_latency > longint'(ctrl_wait) + 2 && start_latency > longint'(level_wait) + 2,
                "the frame starts too soon after DQ_PROD to race a write");
    $display("DQ_CTRL write %0d and LEVEL write %0d cycles from setup to completion", ctrl_wait, level_wait);

    for (int set = 1; set >= 0; set--) begin
      bit [31:0] old_value = dq_ctrl_value(set ? DESC_VERSION_FOV : DESC_VERSION_INT8);
      bit [31:0] new_value = dq_ctrl_value(set ? DESC_VERSION_INT8 : DESC_VERSION_FOV);
      case_data old_case = set ? fp16 : int8;
      case_data new_case = set ? int8 : fp16;
      foreach (offsets[k]) begin
        string what = $sformatf("DQ_CTRL.FORMAT %s %0d cycles from the accept cycle", set ? "1 to 2" : "2 to 1", offsets[k]);
        queued_frame first = new_frame(int8, "first frame", 0, 0, 1, DESC_VERSION_INT8);
        queued_frame second = new_frame(int8, "second frame", 0, 0, 1, DESC_VERSION_INT8);
        first.c = (offsets[k] < 0) ? new_case : old_case;
        second.c = new_case;
        race_pair(first, second, entry, REG_DQ_CTRL, old_value, new_value, offsets[k], ctrl_wait, what);
      end
    end

    foreach (versions[v]) begin
      case_data expected = (versions[v] == DESC_VERSION_INT8) ? int8 : fp16;
      env.apb.write(REG_DQ_CTRL, dq_ctrl_value(versions[v]));
      foreach (offsets[k]) begin
        string what = $sformatf("LEVEL[%0d] written %0d cycles from the accept cycle at version %0d", level, offsets[k],
                                versions[v]);
        queued_frame first = new_frame(int8, "first frame", 0, 0, 1, DESC_VERSION_INT8);
        queued_frame second = new_frame(int8, "second frame", 0, 0, 1, DESC_VERSION_INT8);
        first.c = expected;
        second.c = expected;
        race_pair(first, second, entry, level_addr(level), old_word, raced_word, offsets[k], level_wait, what);
      end
    end
    env.apb.write(REG_DQ_CTRL, 0);
    fixed_fetch_pace(0);

    // the register kept the written value for frames from the registers
    env.apb.read_expect(level_addr(level), raced_word, 32'hFFFF_8FFF, "LEVEL register after the races");
    env.apb.write(REG_IRQ_ENABLE, 0);
    env.apb.write(REG_CTRL, 32'h1);
    env.cycles(20);
    env.expect_irq(irq_bit(IRQ_ERR_SCALE), "frame from the registers after the races");
    env.apb.write(level_addr(level), old_word);
    env.render(int8, "frame from the registers with the level written back");
    check_no_stray("FORMAT and LEVEL races");
  endtask

  // reset_int8_frame

  // Reset from the flop in an INT8 frame with MLP requests and writes outstanding, the MLP kept
  // running, then an APB read and a frame start, or the frame start alone, in the first cycle out
  // of reset. The start is refused for want of a scene, and a frame after a reload is exact.
  task automatic test_reset_int8_frame();
    case_data c = get_case("CASE");
    if (c == null) return;
    print_levels(c);
    setup_check(int8_levels(c) > 0, "the case has no INT8 level");
    env.mlp.set_latency("reset");
    env.mlp.reset_with_block = 0;
    env.prepare(c);
    for (int step = 0; step < 2; step++) begin
      string what = step == 0 ? "reset in an INT8 frame, read first" : "reset in an INT8 frame, frame start first";
      longint released;
      int unsigned late = 0;
      env.clear_surfaces(c);
      env.start_frame();
      wait_traffic(64, 1, 400_000);
      $display("%s: reset with %0d MLP requests and %0d AXI writes outstanding", what, env.mlp.count_outstanding(),
               env.axi.writes_out);
      env.reset_block(6, 0);
      released = env.now();
      if (step == 0) begin
        access_after_release(what);
        env.apb.write(REG_CTRL, 32'h1);
      end else begin
        start_at_release(what);
      end
      env.cycles(20);
      env.expect_irq(irq_bit(IRQ_ERR_NO_SCENE), {what, ": frame start out of reset"});
      env.apb.read_expect(REG_STATUS, 32'h8, '1, {what, ": STATUS"});
      env.apb.read_expect(REG_DQ_CTRL, 32'h0, '1, {what, ": DQ_CTRL after reset"});
      for (int l = 0; l < NUM_LEVELS; l++)
        env.apb.read_expect(level_addr(l), level_reset_value(l), '1, $sformatf("%s: LEVEL[%0d] after reset", what, l));
      env.wait_quiet_window();
      if (env.mlp.stale_left != 0)
        tb_fail($sformatf("test setup: %0d stale MLP responses left after the quiet window", env.mlp.stale_left));
      if (env.mlp.stale_in_window == 0) tb_fail("test setup: no stale response arrived after the release");
      env.apb.read_expect(REG_IRQ_STATUS, 32'h0, '1, {what, ": stale MLP responses in the quiet window"});
      foreach (env.axi.write_log[i]) if (env.axi.write_log[i].cycle > released) late++;
      if (late != 0) tb_fail($sformatf("%s: %0d write bursts after the reset", what, late));
      env.write_case_regs(c);
      env.scene_load();
      env.render(c, {what, ", frame after it"});
    end
  endtask

endclass
