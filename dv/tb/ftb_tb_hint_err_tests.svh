class ftb_hint_err_tests extends ftb_hint_tests;

  // hint registers and bits, from the register table rather than the package
  localparam bit [11:0] ADDR_ID           = 12'h000;
  localparam bit [11:0] ADDR_HINT_CTRL    = 12'h014;
  localparam bit [11:0] ADDR_MARGIN       = 12'h018;
  localparam bit [11:0] ADDR_ALPHA_FLOOR  = 12'h01C;
  localparam bit [11:0] ADDR_HINT_LO      = 12'h038;
  localparam bit [11:0] ADDR_HINT_HI      = 12'h03C;
  localparam bit [11:0] ADDR_PREV_LO      = 12'h0AC;
  localparam bit [11:0] ADDR_PREV_HI      = 12'h0BC;
  localparam bit [11:0] ADDR_PERF_HINTED  = 12'h160;
  localparam bit [11:0] ADDR_PERF_SKIPPED = 12'h164;
  localparam bit [11:0] ADDR_HINT_STATUS  = 12'h198;

  localparam bit [31:0] CTRL_READ   = 32'h1;
  localparam bit [31:0] CTRL_WRITE  = 32'h2;
  localparam bit [31:0] CTRL_MASK   = 32'h007F_0773;
  localparam bit [31:0] CTRL_RESET  = 32'h10;
  localparam bit [31:0] MARGIN_MASK = 32'h00FF_FFFF;
  localparam bit [31:0] MARGIN_RESET = 32'h0000_8000;
  localparam bit [31:0] FLOOR_MASK  = 32'h003F_FFFF;

  localparam int unsigned IRQ_OVERLAP   = 14;
  localparam int unsigned IRQ_HINT_READ = 15;
  localparam bit [2:0]    VERSION_HINT  = 3'd3;

  localparam bit [39:0] HINT_SURFACES = 40'h31_0000_0000;

  // surfaces of the two views, and a copy that only a stray read would reach
  localparam bit [39:0] SURFACE_A0   = HINT_SURFACES + 40'h20_0000;
  localparam bit [39:0] SURFACE_A1   = HINT_SURFACES + 40'h21_0000;
  localparam bit [39:0] SURFACE_B0   = HINT_SURFACES + 40'h22_0000;
  localparam bit [39:0] SURFACE_B1   = HINT_SURFACES + 40'h23_0000;
  localparam bit [39:0] SURFACE_COPY = HINT_SURFACES + 40'h24_0000;

  function new(ftb_env env);
    super.new(env);
  endfunction

  virtual function bit owns(string name);
    return name inside {"hint_overlap", "hint_malformed", "queue_versions_hint", "hint_read_error", "hint_write_error",
                        "hint_reg_race_start", "hint_reg_race_ctrl", "hint_reg_race_margin", "hint_reg_race_floor",
                        "hint_reg_race_prev", "hint_reg_race_stale", "reset_hint_frame", "hint_desc_fields"} ||
           super.owns(name);
  endfunction

  virtual function longint unsigned watchdog(string name);
    if (name inside {"hint_overlap", "hint_malformed", "queue_versions_hint", "hint_read_error", "hint_write_error",
                     "hint_reg_race_start", "hint_reg_race_ctrl", "hint_reg_race_margin", "hint_reg_race_floor",
                     "hint_reg_race_prev", "hint_reg_race_stale", "reset_hint_frame", "hint_desc_fields"})
      return 64'd8_000_000;
    return super.watchdog(name);
  endfunction

  virtual task hint_dispatch(string name, output bit known);
    known = 1;
    case (name)
      "hint_overlap":         test_hint_overlap();
      "hint_malformed":       test_hint_malformed();
      "queue_versions_hint":  test_queue_versions_hint();
      "hint_read_error":      test_hint_read_error();
      "hint_write_error":     test_hint_write_error();
      "hint_reg_race_start":  test_hint_reg_race("start");
      "hint_reg_race_ctrl":   test_hint_reg_race("ctrl");
      "hint_reg_race_margin": test_hint_reg_race("margin");
      "hint_reg_race_floor":  test_hint_reg_race("floor");
      "hint_reg_race_prev":   test_hint_reg_race("prev");
      "hint_reg_race_stale":  test_hint_reg_race("stale");
      "reset_hint_frame":     test_reset_hint_frame();
      "hint_desc_fields":     test_hint_desc_fields();
      default:                super.hint_dispatch(name, known);
    endcase
  endtask

  function automatic bit [31:0] bit_of(int unsigned index);
    return 32'd1 << index;
  endfunction

  // hint registers and descriptor words

  task automatic write_hint_regs(bit [31:0] ctrl, bit [39:0] hint_base, bit [39:0] prev_base);
    env.apb.write(ADDR_HINT_CTRL, ctrl);
    env.apb.write(ADDR_HINT_LO, hint_base[31:0]);
    env.apb.write(ADDR_HINT_HI, {24'h0, hint_base[39:32]});
    env.apb.write(ADDR_PREV_LO, prev_base[31:0]);
    env.apb.write(ADDR_PREV_HI, {24'h0, prev_base[39:32]});
  endtask

  // Words 5 to 7, 14, 15, 43 and 47 of a descriptor. With junk the bits that no version reads are
  // random; bits 11:0 of the address words are read at version 3, so they stay as given.
  function automatic void set_hint_words(queued_frame f, bit [31:0] ctrl, bit [31:0] margin, bit [31:0] floor,
                                         bit [39:0] hint_base, bit [39:0] prev_base);
    f.words[5]  = ctrl & CTRL_MASK;
    f.words[6]  = margin & MARGIN_MASK;
    f.words[7]  = floor & FLOOR_MASK;
    f.words[14] = hint_base[31:0];
    f.words[15] = {24'h0, hint_base[39:32]};
    f.words[43] = prev_base[31:0];
    f.words[47] = {24'h0, prev_base[39:32]};
    if (f.junk) begin
      f.words[5]  |= $urandom() & ~CTRL_MASK;
      f.words[6]  |= $urandom() & ~MARGIN_MASK;
      f.words[7]  |= $urandom() & ~FLOOR_MASK;
      f.words[15] |= {$urandom(), 8'h0};
      f.words[47] |= {$urandom(), 8'h0};
    end
  endfunction

  // hint words that would change the frame if a version below 3 took them
  function automatic void hostile_hint_words(queued_frame f);
    f.words[5]  = $urandom() | CTRL_READ | CTRL_WRITE;
    f.words[6]  = $urandom();
    f.words[7]  = $urandom() | 32'h0030_0000;
    f.words[14] = $urandom();
    f.words[15] = $urandom();
    f.words[43] = $urandom();
    f.words[47] = $urandom();
  endfunction

  // hint flags and surfaces of the frame a case stands for
  function automatic void set_case_hints(case_data c, bit read, bit write, bit [39:0] hint_base, bit [39:0] prev_base);
    c.hint_read = read;
    c.hint_write = write;
    c.hint_base = hint_base;
    c.prev_hint_base = prev_base;
  endfunction

  // every ray of the empty scene misses, so each block holds hint 0 and code 0 of rate 1
  function automatic void zero_hints(case_data c);
    c.exp_hint = new[c.tiles()];
    foreach (c.exp_hint[n]) c.exp_hint[n] = '0;
  endfunction

  // every hint beat of a queued frame, written once and equal to the expected surface
  function automatic bit check_hint_surface(bit [39:0] base, case_data c, string what);
    int unsigned bad = 0, unwritten = 0, rewritten = 0;
    for (int unsigned n = 0; n < c.tiles(); n++) begin
      bit [34:0] key = 35'((base + 40'(32 * n)) >> 5);
      if (!env.axi.beat_writes.exists(key)) begin
        unwritten++;
        continue;
      end
      if (env.axi.beat_writes[key] != 1) rewritten++;
      if (env.axi.mem[key] != c.exp_hint[n]) begin
        bad++;
        if (bad <= 4)
          $display("  hint beat of tile %0d: expected %064h, seen %064h", n, c.exp_hint[n], env.axi.mem[key]);
      end
    end
    if (bad || unwritten || rewritten) begin
      tb_fail($sformatf("%s: %0d hint beats differ from the expected surface, %0d unwritten, %0d written twice", what, bad,
                        unwritten, rewritten));
      return 0;
    end
    $display("%s: hint surface at %s matches (%0d tiles)", what, hex40(base), c.tiles());
    return 1;
  endfunction

  function automatic int unsigned hint_writes_since(int unsigned log_before);
    int unsigned count = 0;
    foreach (env.axi.write_log[i]) if (i >= log_before && env.axi.write_log[i].len == 0) count++;
    return count;
  endfunction

  // hint reads logged from entry log_before on, issued after the cycle given
  function automatic int unsigned hint_reads_since(int unsigned log_before, longint after = -1);
    int unsigned count = 0;
    foreach (env.axi.read_log[i])
      if (i >= log_before && env.axi.read_log[i].id == AXI_ID_HINT && env.axi.read_log[i].cycle > after) count++;
    return count;
  endfunction

  // registers and counters that a refused start must leave alone

  task automatic snapshot_state(ref bit [31:0] values[$]);
    bit [11:0] addrs[$];
    perf_addresses(addrs);
    addrs.push_back(ADDR_PERF_HINTED);
    addrs.push_back(ADDR_PERF_SKIPPED);
    addrs.push_back(REG_STATUS);
    addrs.push_back(ADDR_HINT_STATUS);
    addrs.push_back(REG_DQ_CONS);
    read_counters(addrs, values);
  endtask

  // A frame start through CTRL that must be refused with exactly the given flag and change nothing
  // else. irq_o must follow the flag through IRQ_ENABLE and drop with the clearing write.
  task automatic expect_refused(int unsigned flag, string what);
    bit [31:0] held[$], after[$];
    bit [31:0] irq, enable;
    bit raised;
    int unsigned reads = env.axi.ar_count, writes = env.axi.aw_count;
    env.apb.read(REG_IRQ_STATUS, irq);
    if (irq != 0) env.apb.write(REG_IRQ_STATUS, irq);
    env.apb.read(REG_IRQ_ENABLE, enable);
    raised = (enable & bit_of(flag)) != 0;
    snapshot_state(held);
    if (env.ctl.irq !== 1'b0) tb_fail($sformatf("%s: irq_o high before the start, IRQ_STATUS clear", what));
    env.apb.write(REG_CTRL, 32'h1);
    env.cycles(40);
    if (env.ctl.irq !== raised)
      tb_fail($sformatf("%s: irq_o %b after the refused start with IRQ_ENABLE 0x%04h, expected %b", what, env.ctl.irq,
                        enable, raised));
    env.apb.read_expect(REG_IRQ_STATUS, bit_of(flag), '1, {what, ": IRQ_STATUS after the refused start"});
    env.apb.write(REG_IRQ_STATUS, bit_of(flag));
    env.cycles(2);
    if (env.ctl.irq !== 1'b0) tb_fail($sformatf("%s: irq_o high after the clearing write", what));
    snapshot_state(after);
    foreach (held[i])
      if (after[i] != held[i])
        tb_fail($sformatf("%s: register %0d of the snapshot moved from 0x%08h to 0x%08h", what, i, held[i], after[i]));
    if (env.axi.ar_count != reads || env.axi.aw_count != writes)
      tb_fail($sformatf("%s: %0d reads and %0d writes on AXI after a refused start", what, env.axi.ar_count - reads,
                        env.axi.aw_count - writes));
  endtask

  // one frame through CTRL with the given hint flags, against the model and the expected hint surface
  task automatic hinted_render(case_data c, bit [31:0] ctrl, bit [39:0] hint_base, bit [39:0] prev_base, bit stale,
                               string what, bit [31:0] extra_irq = 0);
    int unsigned reads_before;
    bit read = ctrl[0] && !stale;
    write_hint_regs(ctrl, hint_base, prev_base);
    set_case_hints(c, read, ctrl[1], hint_base, prev_base);
    env.guard_surfaces(c);
    reads_before = env.axi.read_log.size();
    env.render(c, what, 0, extra_irq);
    if (!read && hint_reads_since(reads_before) != 0)
      tb_fail($sformatf("%s: %0d hint reads in a frame that must read none", what, hint_reads_since(reads_before)));
    if (read && hint_reads_since(reads_before) == 0)
      tb_fail($sformatf("%s: no hint read in a frame with reading on", what));
  endtask

  // hint_overlap

  // The empty 16x16 scene has no hit ray, so its hint surface is zero whatever the hints read, and
  // 32 W H is 8 KiB, two steps of the 4 KiB aligned bases.
  task automatic test_hint_overlap();
    case_data c = get_case("CASE");
    bit [39:0] prev = HINT_SURFACES + 40'h10_0000;
    bit [39:0] span;
    bit [31:0] both = CTRL_RESET | CTRL_READ | CTRL_WRITE;
    bit [31:0] level_word;
    int unsigned entry = 1;
    if (c == null) return;
    span = 40'(32 * c.tiles());
    setup_check(span == 40'h2000, "the case is not 16x16 tiles");
    setup_check(c.counts.exists("hits") && c.counts["hits"] == 0, "rays of the case hit the box");
    zero_hints(c);

    // ERR_NO_SCENE comes first
    write_hint_regs(both, prev, prev);
    env.apb.write(REG_IRQ_ENABLE, 0);
    expect_refused(int'(IRQ_ERR_NO_SCENE), "overlapping surfaces without a scene");
    env.prepare(c);

    // accepted at exactly 32 W H on either side
    hinted_render(c, both, prev + span, prev, 0, "hint surface 32 W H above the one read");
    hinted_render(c, both, prev - span, prev, 0, "hint surface 32 W H below the one read");

    // refused within 32 W H, the counters of the last frame kept
    env.apb.write(REG_IRQ_ENABLE, bit_of(IRQ_OVERLAP));
    write_hint_regs(both, prev, prev);
    expect_refused(IRQ_OVERLAP, "one hint surface for reading and writing, ERR_HINT_OVERLAP enabled");
    overlap_masked(prev);
    env.apb.write(REG_IRQ_ENABLE, 0);
    write_hint_regs(both, prev + span - 40'h1000, prev);
    expect_refused(IRQ_OVERLAP, "hint surface one 4 KiB step short above");
    write_hint_regs(both, prev - span + 40'h1000, prev);
    expect_refused(IRQ_OVERLAP, "hint surface one 4 KiB step short below");
    write_hint_regs(both, 40'h01_0000_0000, 40'h00_FFFF_F000);
    expect_refused(IRQ_OVERLAP, "surfaces 4 KiB apart across address bit 32");
    write_hint_regs(both, 40'h00_FFFF_F000, 40'h01_0000_0000);
    expect_refused(IRQ_OVERLAP, "surfaces 4 KiB apart across address bit 32, reversed");

    // 129x1 tiles: 32 W H just above 4 KiB, so surfaces one step apart still overlap
    env.apb.write(REG_IMG_TILES, 32'h0181);
    write_hint_regs(both, prev + 40'h1000, prev);
    expect_refused(IRQ_OVERLAP, "129x1 tiles, hint surfaces 4 KiB apart");

    // images whose 32 W H needs more than 16 bits
    begin
      bit [15:0] sizes[6] = '{16'h4040, 16'h4040, 16'h4040, 16'hFFFF, 16'hFFFF, 16'hFFFF};
      bit [39:0] writes[6] = '{prev + 40'h1_F000, prev - 40'h1_F000, 40'h01_0000_F000, prev + 40'h1F_C000,
                               prev - 40'h1F_C000, 40'h01_001F_B000};
      bit [39:0] reads[6] = '{prev, prev, 40'h00_FFFF_0000, prev, prev, 40'h00_FFFF_F000};
      foreach (sizes[i]) begin
        string what = $sformatf("%0dx%0d tiles, hint surface at %s and read surface at %s", sizes[i][7:0],
                                sizes[i][15:8], hex40(writes[i]), hex40(reads[i]));
        setup_check(overlap_rule(sizes[i], writes[i], reads[i]), {what, " do not overlap by the rule"});
        env.apb.write(REG_IMG_TILES, {16'h0, sizes[i]});
        write_hint_regs(both, writes[i], reads[i]);
        expect_refused(IRQ_OVERLAP, what);
      end
    end

    // an image of zero tiles never overlaps and writes nothing
    begin
      bit [31:0] irq;
      int unsigned writes = env.axi.aw_count, reads = env.axi.ar_count;
      env.apb.write(REG_IMG_TILES, 32'h1000);
      write_hint_regs(both, prev, prev);
      env.apb.write(REG_CTRL, 32'h1);
      env.cycles(40);
      env.apb.read(REG_IRQ_STATUS, irq);
      if (irq != irq_bit(IRQ_FRAME_DONE))
        tb_fail($sformatf("frame of zero tiles with one hint surface: IRQ_STATUS %s, expected FRAME_DONE", irq_names(irq)));
      env.apb.write(REG_IRQ_STATUS, irq);
      if (env.axi.aw_count != writes || env.axi.ar_count != reads)
        tb_fail("frame of zero tiles with one hint surface: traffic on AXI");
      env.apb.write(REG_IMG_TILES, c.reg_value(REG_IMG_TILES, 32'h0101));
    end

    // the earlier checks win
    env.apb.write(REG_POSE_BASE + 12'h0C, 32'h0048_0000);
    expect_refused(int'(IRQ_ERR_ORIGIN), "origin out of range and overlapping surfaces");
    env.apb.write(REG_POSE_BASE + 12'h0C, c.reg_value(REG_POSE_BASE + 12'h0C, 0));
    level_word = c.reg_value(level_addr(4), level_reset_value(4));
    env.apb.write(level_addr(4), {5'd31, level_word[26:16], 1'b1, level_word[14:0]});
    expect_refused(int'(IRQ_ERR_SCALE), "INT8 level at scale exponent 31 and overlapping surfaces");
    env.apb.write(level_addr(4), level_word);

    // reading alone or writing alone takes one surface, and a hint write error sets STALE
    hinted_render(c, CTRL_RESET | CTRL_READ, prev, prev, 0, "reading alone from the surface it names for writing");
    env.axi.arm_errors();
    env.axi.hint_wr_resp_at[3] = 2'b10;
    hinted_render(c, CTRL_RESET | CTRL_WRITE, prev, prev, 0, "writing alone with an error on the fourth hint burst",
                  irq_bit(IRQ_ERR_AXI_WRITE));
    env.axi.arm_errors();
    env.apb.read_expect(ADDR_HINT_STATUS, 32'h1, '1, "HINT_STATUS after the hint write error");

    // STALE plays no part in the check, and a frame under STALE reads no hints
    write_hint_regs(both, prev, prev);
    expect_refused(IRQ_OVERLAP, "one hint surface with STALE set");
    hinted_render(c, both, {8'h01, prev[31:0]}, {8'h00, prev[31:0]}, 1,
                  "surfaces 4 GiB apart with STALE set");
    env.apb.write(ADDR_HINT_STATUS, 32'h1);
    env.apb.read_expect(ADDR_HINT_STATUS, 32'h0, '1, "HINT_STATUS after the clearing write");

    // start while busy comes first
    begin
      bit [31:0] irq;
      write_hint_regs(CTRL_RESET, prev, prev);
      env.clear_surfaces(c);
      set_case_hints(c, 0, 0, prev, prev);
      env.guard_surfaces(c);
      env.hint_windows(c);
      env.apb.write(REG_IRQ_ENABLE, irq_bit(IRQ_FRAME_DONE));
      env.start_frame();
      write_hint_regs(both, prev, prev);
      env.apb.write(REG_CTRL, 32'h1);
      env.cycles(4);
      env.apb.read(REG_IRQ_STATUS, irq);
      if (irq != irq_bit(IRQ_ERR_START_BUSY))
        tb_fail($sformatf("start in a frame with overlapping surfaces: IRQ_STATUS %s, expected ERR_START_BUSY",
                          irq_names(irq)));
      env.apb.write(REG_IRQ_STATUS, irq_bit(IRQ_ERR_START_BUSY));
      env.wait_frame(c, env.frame_timeout(c), 0, "frame with a refused start beside it");
      void'(env.sb.compare(c, "frame with a refused start beside it"));
    end

    // the same rule for a version 3 descriptor
    hint_overlap_queue(c, prev, span, entry);
    check_no_stray_hints("overlap checks");
    large_frame_accepted(c, prev);
  endtask

  // the overlap of the specification, on 40-bit addresses
  function automatic bit overlap_rule(bit [15:0] tiles, bit [39:0] write_base, bit [39:0] read_base);
    longint unsigned size = 64'd32 * tiles[7:0] * tiles[15:8];
    longint unsigned distance = (write_base > read_base) ? write_base - read_base : read_base - write_base;
    return distance < size;
  endfunction

  // ERR_HINT_OVERLAP set while masked leaves irq_o low, and enabling it raises irq_o
  task automatic overlap_masked(bit [39:0] prev);
    string what = "refused start with ERR_HINT_OVERLAP masked";
    bit [31:0] both = CTRL_RESET | CTRL_READ | CTRL_WRITE;
    write_hint_regs(both, prev, prev);
    env.apb.write(REG_IRQ_ENABLE, IRQ_ALL & ~bit_of(IRQ_OVERLAP));
    env.apb.write(REG_CTRL, 32'h1);
    env.cycles(40);
    env.apb.read_expect(REG_IRQ_STATUS, bit_of(IRQ_OVERLAP), '1, {what, ": IRQ_STATUS"});
    if (env.ctl.irq !== 1'b0) tb_fail($sformatf("%s: irq_o high", what));
    env.apb.write(REG_IRQ_ENABLE, bit_of(IRQ_OVERLAP));
    env.cycles(2);
    if (env.ctl.irq !== 1'b1) tb_fail($sformatf("%s: irq_o low once the bit was enabled", what));
    env.apb.write(REG_IRQ_STATUS, bit_of(IRQ_OVERLAP));
    env.cycles(2);
    if (env.ctl.irq !== 1'b0) tb_fail($sformatf("%s: irq_o high after the clearing write", what));
  endtask

  // A frame of 64x64 tiles whose surfaces lie exactly 32 W H (128 KiB) apart must start. It would
  // take far too long to finish, so it is ended by a reset once its first hint bursts are out.
  task automatic large_frame_accepted(case_data c, bit [39:0] prev);
    string what = "64x64 tiles with the hint surfaces 128 KiB apart";
    bit [31:0] both = CTRL_RESET | CTRL_READ | CTRL_WRITE;
    bit [39:0] hint_base = prev + 40'h2_0000;
    bit [31:0] status;
    int unsigned hint_writes = env.axi.hint_aw_count, hint_reads = env.axi.hint_ar_count, late = 0;
    longint deadline, released;
    setup_check(!overlap_rule(16'h4040, hint_base, prev), {what, " overlap by the rule"});
    env.apb.write(REG_IRQ_ENABLE, 0);
    env.apb.read_expect(ADDR_HINT_STATUS, 32'h0, '1, {what, ": HINT_STATUS before the start"});
    env.apb.write(REG_IMG_TILES, 32'h4040);
    write_hint_regs(both, hint_base, prev);
    env.clear_surfaces(c);
    env.axi.guard_off();
    env.axi.guard_window(c.rgba_base, 64'd4096 * RGBA_TILE_BEATS * 32);
    env.axi.guard_window(c.depth_base, 64'd4096 * DEPTH_TILE_BEATS * 32);
    env.axi.guard_window(hint_base, 64'h2_0000);
    env.axi.hint_windows_off();
    env.axi.hint_write_window(hint_base, 64'h2_0000);
    env.axi.hint_read_window(prev, 64'h2_0000);
    env.apb.write(REG_CTRL, 32'h1);

    deadline = env.now() + 200_000;
    while ((env.axi.hint_aw_count - hint_writes < 4 || env.axi.hint_ar_count == hint_reads) && env.now() < deadline)
      env.cycles(1);
    if (env.axi.hint_aw_count - hint_writes < 4 || env.axi.hint_ar_count == hint_reads)
      tb_fail($sformatf("%s: %0d hint writes and %0d hint reads in 200000 cycles", what,
                        env.axi.hint_aw_count - hint_writes, env.axi.hint_ar_count - hint_reads));
    env.apb.read_expect(REG_IRQ_STATUS, 32'h0, '1, {what, ": IRQ_STATUS in the frame"});
    env.apb.read(REG_STATUS, status);
    if (!status[STATUS_FRAME_BUSY]) tb_fail($sformatf("%s: FRAME_BUSY clear, STATUS 0x%02h", what, status));
    $display("%s: started, %0d hint writes and %0d hint reads before the reset", what,
             env.axi.hint_aw_count - hint_writes, env.axi.hint_ar_count - hint_reads);

    env.reset_block(8);
    released = env.now();
    env.wait_reset_done();
    env.cycles(200);
    env.apb.read_expect(REG_STATUS, 32'h8, '1, {what, ": STATUS after the reset"});
    env.apb.read_expect(REG_IRQ_STATUS, 32'h0, '1, {what, ": IRQ_STATUS after the reset"});
    foreach (env.axi.write_log[i]) if (env.axi.write_log[i].cycle > released) late++;
    foreach (env.axi.read_log[i]) if (env.axi.read_log[i].cycle > released) late++;
    if (late != 0) tb_fail($sformatf("%s: %0d bursts after the reset", what, late));
  endtask

  // A ring at version 3: surfaces 32 W H apart run, one 4 KiB step less halts the queue at that entry
  // with ERR_DESC_BAD, and the entry fixed to reading alone runs after a restart. The size is the
  // descriptor's, so the registers hold 1x1 tiles for the refusal and 64x64 tiles for a last frame
  // 32 W H apart.
  task automatic hint_overlap_queue(case_data c, bit [39:0] prev, bit [39:0] span, ref int unsigned entry);
    string what = "version 3 descriptor with overlapping hint surfaces";
    bit [31:0] both = CTRL_RESET | CTRL_READ | CTRL_WRITE;
    queued_frame good, bad, below;
    bit [39:0] good_hint = prev + span;
    setup_ring(entry);
    env.apb.write(REG_IMG_TILES, 32'h0101);
    env.apb.write(REG_IRQ_ENABLE, IRQ_ALL);
    env.axi.hint_windows_off();
    env.axi.hint_write_window(good_hint, longint'(span));
    env.axi.hint_read_window(prev, longint'(span));
    env.axi.guard_off();

    good = new_frame(c, "descriptor with surfaces 32 W H apart", 0, 0, 1, VERSION_HINT);
    set_hint_words(good, both, MARGIN_RESET, 0, good_hint, prev);
    bad = new_frame(c, "descriptor with surfaces one 4 KiB step closer", 0, 0, 1, VERSION_HINT);
    set_hint_words(bad, both, MARGIN_RESET, 0, prev + span - 40'h1000, prev);
    put(good, entry);
    put(bad, next_entry(entry));
    env.clear_surfaces(c);

    watch_begin();
    env.apb.write(REG_DQ_CTRL, dq_ctrl_value(VERSION_HINT));
    env.apb.write(REG_DQ_PROD, next_entry(entry, 2));
    watch(bad.entry, irq_bit(IRQ_FRAME_DONE) | irq_bit(IRQ_ERR_DESC_BAD), 1,
          queue_timeout(0, 0) + env.frame_timeout(c), what);
    settle(2000, irq_bit(IRQ_FRAME_DONE) | irq_bit(IRQ_ERR_DESC_BAD), what);
    check_halt(bad.entry, what);
    void'(check_frame(good, what));
    void'(check_hint_surface(good_hint, c, {what, ", first frame"}));
    check_not_started(bad, what);

    // reading alone from the same pair of surfaces is accepted
    disable_queue(what);
    set_hint_words(bad, CTRL_RESET | CTRL_READ, MARGIN_RESET, 0, prev + span - 40'h1000, prev);
    put(bad, bad.entry);
    watch_begin();
    env.apb.write(REG_DQ_CTRL, dq_ctrl_value(VERSION_HINT));
    watch(next_entry(entry, 2), irq_bit(IRQ_FRAME_DONE) | irq_bit(IRQ_QUEUE_EMPTY), 0,
          queue_timeout(0, 0) + env.frame_timeout(c), {what, ", fixed to reading alone"});
    wait_engine_idle(what);
    settle(300, irq_bit(IRQ_FRAME_DONE) | irq_bit(IRQ_QUEUE_EMPTY), {what, ", fixed to reading alone"});
    void'(check_frame(bad, {what, ", fixed to reading alone"}));
    env.apb.write(REG_DQ_CTRL, 0);
    entry = next_entry(entry, 2);

    // 32 W H below the surface read, with registers whose 32 W H is 128 KiB
    env.apb.write(REG_IMG_TILES, 32'h4040);
    below = new_frame(c, "descriptor with surfaces 32 W H apart, registers at 64x64 tiles", 0, 0, 1, VERSION_HINT);
    set_hint_words(below, both, MARGIN_RESET, 0, prev - span, prev);
    env.axi.hint_windows_off();
    env.axi.hint_write_window(prev - span, longint'(span));
    env.axi.hint_read_window(prev, longint'(span));
    env.axi.clear_range(prev - span, longint'(span));
    run_queue('{below}, entry, 0, {what, ", registers at 64x64 tiles"});
    void'(check_hint_surface(prev - span, c, {what, ", registers at 64x64 tiles"}));
    entry = next_entry(entry);
    env.apb.write(REG_IMG_TILES, c.reg_value(REG_IMG_TILES, 32'h0101));
  endtask

  // every write burst belongs to a queued frame's color or depth surface or is a hint beat inside
  // the windows the axi model was given, which it checks at the AW
  function automatic void check_no_stray_hints(string what);
    int unsigned stray = 0;
    foreach (env.axi.write_log[i]) begin
      bit owned = env.axi.write_log[i].len == 0;
      foreach (frames[k]) if (in_surface(frames[k], env.axi.write_log[i].addr, env.axi.write_log[i].len)) owned = 1;
      if (!owned) begin
        stray++;
        if (stray <= 4) $display("  write burst at %s len %0d outside every queued surface",
                                 hex40(env.axi.write_log[i].addr), env.axi.write_log[i].len);
      end
    end
    if (stray != 0) tb_fail($sformatf("%s: %0d write bursts outside the queued surfaces", what, stray));
  endfunction

  // hint_malformed

  // Bits 11:0 of a hint surface address make a version 3 descriptor malformed, with reading and
  // writing on or off; the queue halts at it. The same bits at versions 0 to 2 are ignored.
  task automatic test_hint_malformed();
    case_data good = get_case("CASE");
    case_data busy = get_case("CASE_B");
    string kinds[4] = '{"written surface bit 11, hints off", "read surface bit 0, hints off",
                        "written surface bits 11:0, writing on", "read surface bit 5, reading on"};
    int unsigned entry = 0;
    if (good == null || busy == null) return;
    same_scene(good, busy);
    env.axi.set_timing("quick");
    prepare_queue(good, entry);
    env.axi.hint_windows_off();

    foreach (kinds[k]) begin
      string what = $sformatf("version 3 descriptor, %s", kinds[k]);
      queued_frame prior = new_frame(busy, "frame before", 0, 0, 1, VERSION_HINT);
      queued_frame bad = new_frame(good, {"frame with ", kinds[k]}, 0, 0, 1, VERSION_HINT);
      queued_frame after = new_frame(good, "frame after", 0, 0, 1, VERSION_HINT);
      bit [39:0] hint_base = HINT_SURFACES + 40'(32'h0010_0000 * k);
      bit [39:0] prev_base = hint_base + 40'h8_0000;
      bit fix = (k % 2 == 0);
      set_hint_words(prior, $urandom() & ~(CTRL_READ | CTRL_WRITE), $urandom(), 0, hint_base, prev_base);
      set_hint_words(after, $urandom() & ~(CTRL_READ | CTRL_WRITE), $urandom(), 0, hint_base, prev_base);
      case (k)
        0: set_hint_words(bad, CTRL_RESET, MARGIN_RESET, 0, hint_base | 40'h800, prev_base);
        1: set_hint_words(bad, CTRL_RESET, MARGIN_RESET, 0, hint_base, prev_base | 40'h001);
        2: set_hint_words(bad, CTRL_RESET | CTRL_WRITE, MARGIN_RESET, 0, hint_base | 40'hFFF, prev_base);
        default: set_hint_words(bad, CTRL_RESET | CTRL_READ, MARGIN_RESET, 0, hint_base, prev_base | 40'h020);
      endcase
      put(prior, entry);
      put(bad, next_entry(entry));
      put(after, next_entry(entry, 2));

      watch_begin();
      env.apb.write(REG_DQ_CTRL, dq_ctrl_value(VERSION_HINT));
      env.apb.write(REG_DQ_PROD, next_entry(entry, 3));
      watch(bad.entry, irq_bit(IRQ_FRAME_DONE) | irq_bit(IRQ_ERR_DESC_BAD), 1,
            queue_timeout(0, 0) + env.frame_timeout(busy), what);
      settle(2000, irq_bit(IRQ_FRAME_DONE) | irq_bit(IRQ_ERR_DESC_BAD), what);
      check_halt(bad.entry, what);
      void'(check_frame(prior, what));
      check_not_started(bad, what);
      check_not_started(after, what);

      // restart with the low bits cleared, or with DQ_CONS past the entry
      disable_queue(what);
      if (fix) begin
        set_hint_words(bad, CTRL_RESET, MARGIN_RESET, 0, hint_base, prev_base);
        put(bad, bad.entry);
      end else begin
        env.apb.write(REG_DQ_CONS, next_entry(bad.entry));
      end
      watch_begin();
      env.apb.write(REG_DQ_CTRL, dq_ctrl_value(VERSION_HINT));
      watch(next_entry(entry, 3), irq_bit(IRQ_FRAME_DONE) | irq_bit(IRQ_QUEUE_EMPTY), 0,
            queue_timeout(0, 0) + 2 * env.frame_timeout(good), {what, ", restarted"});
      wait_engine_idle(what);
      settle(300, irq_bit(IRQ_FRAME_DONE) | irq_bit(IRQ_QUEUE_EMPTY), {what, ", restarted"});
      expect_count(IRQ_FRAME_DONE, fix ? 2 : 1, {what, ", restarted"});
      if (fix) void'(check_frame(bad, {what, ", fixed"}));
      else check_not_started(bad, {what, ", skipped"});
      void'(check_frame(after, {what, ", restarted"}));
      env.apb.write(REG_DQ_CTRL, 0);
      entry = next_entry(entry, 3);
    end

    // versions 0 to 2 read none of the hint words
    for (int version = 0; version < VERSION_HINT; version++) begin
      queued_frame f[$];
      for (int k = 0; k < 2; k++) begin
        queued_frame g = new_frame(good, $sformatf("frame %0d at version %0d with hint address bits 11:0 set", k, version),
                                   0, 0, 1, 3'(version));
        hostile_hint_words(g);
        g.words[14][11:0] = 12'h800 | 12'($urandom());
        g.words[43][11:0] = 12'h001 | 12'($urandom());
        f.push_back(g);
      end
      run_ring(f, entry, dq_ctrl_value(3'(version)), $sformatf("hint address bits 11:0 at version %0d", version));
      entry = next_entry(entry, 2);
    end
    if (env.axi.hint_ar_count != 0 || env.axi.hint_aw_count != 0)
      tb_fail($sformatf("hint address checks: %0d hint reads and %0d hint writes", env.axi.hint_ar_count,
                        env.axi.hint_aw_count));
    check_no_stray("hint address checks");
  endtask

  // queue_versions_hint

  // Rings at versions 0 to 3 whose ignored words and bits are random. Below version 3 the hint words
  // ask for reading, writing and an ALPHA_FLOOR that the second case shows changes the image, and
  // the frames must equal the first case. At version 3 the frames take ALPHA_FLOOR from word 7, so
  // the second case is expected where word 7 holds its value.
  task automatic test_queue_versions_hint();
    case_data plain = get_case("CASE");
    case_data floored = get_case("CASE_B");
    bit [31:0] floor;
    int unsigned entry = 3;
    int unsigned differ = 0;
    if (plain == null || floored == null) return;
    same_scene(plain, floored);
    floor = floored.reg_value(ADDR_ALPHA_FLOOR, 0);
    setup_check(floor != 0 && plain.reg_value(ADDR_ALPHA_FLOOR, 0) == 0, "the cases do not differ in ALPHA_FLOOR");
    foreach (plain.exp_rgba[i]) if (i < floored.exp_rgba.size() && plain.exp_rgba[i] != floored.exp_rgba[i]) differ++;
    setup_check(differ > 0, "ALPHA_FLOOR does not change the image of the case");
    prepare_queue(plain, entry);
    env.axi.hint_windows_off();

    for (int version = 0; version <= VERSION_HINT; version++) begin
      queued_frame f[$];
      for (int k = 0; k < 3; k++) begin
        queued_frame g = new_frame(plain, $sformatf("frame %0d at version %0d", k, version), 0, 0, 1, 3'(version),
                                   1'($urandom()));
        if (version < VERSION_HINT) begin
          hostile_hint_words(g);
          g.words[7] = (k == 0) ? floor : g.words[7];
        end else begin
          bit [39:0] hint_base = HINT_SURFACES + 40'($urandom_range(255, 0)) * 40'h1000;
          bit [39:0] prev_base = HINT_SURFACES + 40'h100_0000 + 40'($urandom_range(255, 0)) * 40'h1000;
          bit [31:0] ctrl = $urandom() & ~(CTRL_READ | CTRL_WRITE);
          set_hint_words(g, ctrl, $urandom(), (k == 0) ? floor : 0, hint_base, prev_base);
          if (k == 0) g.c = floored;
        end
        f.push_back(g);
      end
      run_ring(f, entry, dq_ctrl_value(3'(version)), $sformatf("ring at version %0d", version));
      entry = next_entry(entry, 3);
    end
    if (env.axi.hint_ar_count != 0 || env.axi.hint_aw_count != 0)
      tb_fail($sformatf("descriptor versions: %0d hint reads and %0d hint writes", env.axi.hint_ar_count,
                        env.axi.hint_aw_count));

    // registers keep what software wrote
    env.apb.read_expect(ADDR_HINT_CTRL, CTRL_RESET, '1, "HINT_CTRL after the rings");
    env.apb.read_expect(ADDR_MARGIN, MARGIN_RESET, '1, "MARGIN after the rings");
    env.apb.read_expect(ADDR_ALPHA_FLOOR, 0, '1, "ALPHA_FLOOR after the rings");
    check_no_stray("descriptor versions with hint words");
  endtask

  // hint_desc_fields

  // A view from version 3 descriptors, one ring per frame so that the counters of every frame are
  // read. The reading frames take DILATE 0 and 4, REFRESH 2 with a PHASE, MARGIN and ALPHA_FLOOR
  // from their words while the registers hold the case's other values, which the case generator
  // has shown to change a frame.
  task automatic test_hint_desc_fields();
    case_data first = get_case("CASE");
    case_data v[$];
    longint unsigned held[string];
    bit [31:0] held_ctrl, held_margin, held_floor;
    bit dilate0 = 0, dilate4 = 0;
    int unsigned entry = 5, tiles;
    if (first == null) return;
    if (!first.read_pairs({first.dir, "/held_regs.txt"}, held) || !held.exists("hint_ctrl") || !held.exists("margin") ||
        !held.exists("alpha_floor")) begin
      tb_fail($sformatf("case %s: held_regs.txt missing or short", first.dir));
      return;
    end
    held_ctrl = 32'(held["hint_ctrl"]);
    held_margin = 32'(held["margin"]);
    held_floor = 32'(held["alpha_floor"]);
    sequence_of(first, 3, v);
    setup_check(v.size() == 3 && v[1] != null && v[2] != null, "the case is not a view of three frames");
    if (fail_count != 0) return;
    setup_check(v[0].hint_write && !v[0].hint_read, "frame 0 does not write hints alone");
    setup_check(held_ctrl[1:0] == 0, "the held HINT_CTRL reads or writes hints");
    foreach (v[k]) begin
      bit [31:0] ctrl = v[k].reg_value(ADDR_HINT_CTRL, CTRL_RESET);
      bit [31:0] floor = v[k].reg_value(ADDR_ALPHA_FLOOR, 0);
      setup_check(floor != 0 && floor != held_floor, $sformatf("frame %0d: ALPHA_FLOOR zero or the held value", k));
      if (k == 0) continue;
      setup_check(v[k].hint_read && v[k].hint_write && v[k].prev_hint_base == v[k - 1].hint_base &&
                  v[k].counts["hinted"] > 0, $sformatf("frame %0d does not read hints of frame %0d", k, k - 1));
      setup_check(ctrl[6:4] != held_ctrl[6:4] && ctrl[10:8] == 2 && ctrl[22:16] % 4 != held_ctrl[22:16] % 4,
                  $sformatf("frame %0d: DILATE the held value, REFRESH not 2 or PHASE at the held stripe", k));
      setup_check(v[k].reg_value(ADDR_MARGIN, MARGIN_RESET) != held_margin &&
                  v[k].reg_value(ADDR_MARGIN, MARGIN_RESET) != MARGIN_RESET,
                  $sformatf("frame %0d: MARGIN the held or the reset value", k));
      if (ctrl[6:4] == 0) dilate0 = 1;
      if (ctrl[6:4] == 4) dilate4 = 1;
    end
    setup_check(dilate0 && dilate4, "no reading frames at DILATE 0 and 4");
    if (fail_count != 0) return;
    tiles = first.tiles();
    prepare_queue(first, entry);
    env.apb.write(ADDR_HINT_CTRL, held_ctrl);
    env.apb.write(ADDR_MARGIN, held_margin);
    env.apb.write(ADDR_ALPHA_FLOOR, held_floor);
    env.apb.write(ADDR_HINT_LO, SURFACE_COPY[31:0]);
    env.apb.write(ADDR_HINT_HI, {24'h0, SURFACE_COPY[39:32]});
    env.apb.write(ADDR_PREV_LO, SURFACE_COPY[31:0]);
    env.apb.write(ADDR_PREV_HI, {24'h0, SURFACE_COPY[39:32]});

    foreach (v[k]) begin
      string name = $sformatf("descriptor of frame %0d", k);
      queued_frame f = view_frame(v[k], v[k], name, v[k].reg_value(ADDR_HINT_CTRL, CTRL_RESET), v[k].hint_base,
                                  v[k].prev_hint_base);
      int unsigned log_before = env.axi.read_log.size();
      bit [39:0] read_from[$];
      if (v[k].hint_read) read_from.push_back(v[k].prev_hint_base);
      hint_access('{v[k].hint_base}, read_from, tiles);
      env.axi.clear_range(v[k].hint_base, longint'(tiles) * 32);
      env.axi.clear_write_log();
      guard_with_hints('{f}, '{v[k].hint_base}, tiles);
      run_queue('{f}, entry, 0, name);
      entry = next_entry(entry);
      check_hint_reads(v[k], log_before, name);
      check_hint_counts(v[k], name, v[k].hint_read);
      void'(check_hint_surface(v[k].hint_base, v[k], name));
      env.apb.read_expect(ADDR_HINT_STATUS, 32'h0, '1, {name, ": HINT_STATUS"});
    end

    // registers keep what software wrote
    env.apb.read_expect(ADDR_HINT_CTRL, held_ctrl, '1, "HINT_CTRL after the rings");
    env.apb.read_expect(ADDR_MARGIN, held_margin, '1, "MARGIN after the rings");
    env.apb.read_expect(ADDR_ALPHA_FLOOR, held_floor, '1, "ALPHA_FLOOR after the rings");
    check_no_stray_hints("descriptor hint fields");
  endtask

  // sequences

  // frames 0 to count - 1 of a sequence case, each holding every register write up to its own
  function automatic void sequence_of(case_data first, int unsigned count, ref case_data frames_out[$]);
    frames_out.delete();
    frames_out.push_back(first);
    for (int unsigned k = 1; k < count; k++) begin
      case_data earlier = frames_out[k - 1];
      case_data c = new();
      bit [11:0] addrs[$];
      bit [31:0] values[$];
      if (earlier == null || !c.load($sformatf("%s/frame%0d", first.dir, k), earlier)) begin
        frames_out.push_back(null);
        continue;
      end
      foreach (earlier.reg_addr[i]) begin
        addrs.push_back(earlier.reg_addr[i]);
        values.push_back(earlier.reg_data[i]);
      end
      foreach (c.reg_addr[i]) begin
        addrs.push_back(c.reg_addr[i]);
        values.push_back(c.reg_data[i]);
      end
      c.reg_addr = addrs;
      c.reg_data = values;
      frames_out.push_back(c);
    end
  endfunction

  // The model's unhinted frame of a view stands for every frame of that view that reads no hints,
  // and its surfaces must equal those of the view's hinted frames.
  function automatic void check_view(case_data v[$], string name);
    setup_check(v.size() >= 3 && v[0] != null && v[1] != null && v[2] != null, {name, " is not a sequence of three frames"});
    if (v.size() < 3 || v[2] == null) return;
    setup_check(!v[0].hint_read && v[0].hint_write && v[1].hint_read && v[1].hint_write && v[2].hint_read,
                {name, " does not write hints in frame 0 and read them in frames 1 and 2"});
    setup_check(v[0].exp_rgba == v[1].exp_rgba && v[0].exp_depth == v[1].exp_depth && v[0].exp_hint == v[1].exp_hint &&
                v[1].exp_hint == v[2].exp_hint, {name, ": the hinted frames differ from the unhinted one"});
    setup_check(v[1].counts["hinted"] > 0 && v[2].counts["hinted"] > 0, {name, ": no ray is hinted"});
  endfunction

  function automatic void place_hints(bit [39:0] base, bit [255:0] beats[]);
    foreach (beats[n]) env.axi.write_beat(base + 40'(32 * n), beats[n]);
  endfunction

  // hint counters of the last frame against the model, read once the engine is idle
  task automatic check_hint_counts(case_data c, string what, bit hinted = 1);
    bit [31:0] count, skipped;
    env.apb.read(ADDR_PERF_HINTED, count);
    env.apb.read(ADDR_PERF_SKIPPED, skipped);
    if (!hinted) begin
      if (count != 0 || skipped != 0)
        tb_fail($sformatf("%s: PERF_HINTED %0d and PERF_HINT_SKIPPED %0d in a frame that reads no hints", what, count,
                          skipped));
    end else if (count != 32'(c.counts["hinted"]) || skipped != 32'(c.counts["hint_skipped"])) begin
      tb_fail($sformatf("%s: PERF_HINTED %0d and PERF_HINT_SKIPPED %0d, model %0d and %0d", what, count, skipped,
                        c.counts["hinted"], c.counts["hint_skipped"]));
    end
  endtask

  function automatic int unsigned reads_in(bit [39:0] base, int unsigned tiles, int unsigned log_before);
    int unsigned count = 0;
    foreach (env.axi.read_log[i])
      if (i >= log_before && env.axi.read_log[i].id == AXI_ID_HINT && env.axi.read_log[i].addr >= base &&
          env.axi.read_log[i].addr < base + 40'(32 * tiles))
        count++;
    return count;
  endfunction

  // a queued frame of view v at frame k, its surfaces moved to s, checked against expected
  function automatic queued_frame view_frame(case_data v, case_data expected, string name, bit [31:0] ctrl,
                                             bit [39:0] hint_base, bit [39:0] prev_base);
    queued_frame f = new_frame(v, name, 0, 0, 1, VERSION_HINT);
    set_hint_words(f, ctrl, v.reg_value(ADDR_MARGIN, MARGIN_RESET), v.reg_value(ADDR_ALPHA_FLOOR, 0), hint_base,
                   prev_base);
    f.c = expected;
    return f;
  endfunction

  // guard windows of the queued frames' color and depth and of the hint surfaces written
  function automatic void guard_with_hints(queued_frame f[$], bit [39:0] written[$], int unsigned tiles);
    guard_frames(f);
    foreach (written[i]) env.axi.guard_window(written[i], longint'(tiles) * 32);
  endfunction

  function automatic void hint_access(bit [39:0] written[$], bit [39:0] read[$], int unsigned tiles);
    env.axi.hint_windows_off();
    foreach (written[i]) env.axi.hint_write_window(written[i], longint'(tiles) * 32);
    foreach (read[i]) env.axi.hint_read_window(read[i], longint'(tiles) * 32);
  endfunction

  task automatic run_queue(queued_frame f[$], int unsigned first, bit [31:0] extra_irq, string what);
    int unsigned last = next_entry(first, f.size());
    bit [31:0] need = irq_bit(IRQ_FRAME_DONE) | irq_bit(IRQ_QUEUE_EMPTY) | extra_irq;
    foreach (f[k]) put(f[k], next_entry(first, k));
    watch_begin();
    env.apb.write(REG_DQ_CTRL, dq_ctrl_value(VERSION_HINT));
    env.apb.write(REG_DQ_PROD, last);
    watch(last, need, 0, queue_timeout(0, 0) + f.size() * env.frame_timeout(f[0].c), what);
    wait_engine_idle(what);
    settle(500, need, what);
    expect_count(IRQ_FRAME_DONE, f.size(), what);
    foreach (f[k]) void'(check_frame(f[k], what));
    check_last_counts(f[f.size() - 1], what);
    env.apb.write(REG_DQ_CTRL, 0);
  endtask

  // hint_write_error

  // Views A and B alternate in one version 3 ring, each reading the surface its own previous
  // frame wrote. A write error on a hint burst of B's first frame sets STALE, so the next frames
  // of both views read nothing and equal the views' unhinted frames. Once software clears STALE,
  // the third frame of each view reads again and equals the model's hinted frame.
  task automatic test_hint_write_error();
    case_data first_a = get_case("CASE");
    case_data first_b = get_case("CASE_B");
    case_data a[$], b[$];
    queued_frame f[$];
    bit [39:0] written[$], read[$];
    bit [31:0] rw, wo;
    int unsigned entry = 2, tiles, log_before;
    string what = "hint write error in a ring of two views";
    if (first_a == null || first_b == null) return;
    sequence_of(first_a, 3, a);
    sequence_of(first_b, 3, b);
    check_view(a, "view A");
    check_view(b, "view B");
    same_scene(first_a, first_b);
    if (fail_count != 0) return;
    tiles = first_a.tiles();
    rw = a[1].reg_value(ADDR_HINT_CTRL, CTRL_RESET);
    wo = a[0].reg_value(ADDR_HINT_CTRL, CTRL_RESET);
    prepare_queue(first_a, entry);

    f.push_back(view_frame(a[0], a[0], "view A frame 0", wo, SURFACE_A0, SURFACE_A1));
    f.push_back(view_frame(b[0], b[0], "view B frame 0 with a hint write error", wo, SURFACE_B0, SURFACE_B1));
    f.push_back(view_frame(a[1], a[0], "view A frame 1 under STALE", rw, SURFACE_A1, SURFACE_A0));
    f.push_back(view_frame(b[1], b[0], "view B frame 1 under STALE", rw, SURFACE_B1, SURFACE_B0));
    written = '{SURFACE_A0, SURFACE_A1, SURFACE_B0, SURFACE_B1};
    read = '{SURFACE_A0, SURFACE_A1, SURFACE_B0, SURFACE_B1};
    hint_access(written, read, tiles);
    guard_with_hints(f, written, tiles);
    env.axi.clear_write_log();
    env.axi.arm_errors();
    env.axi.hint_wr_resp_at[tiles + tiles / 2] = 2'b10;
    log_before = env.axi.read_log.size();
    run_queue(f, entry, irq_bit(IRQ_ERR_AXI_WRITE), what);
    entry = next_entry(entry, 4);
    if (env.axi.hint_wr_err_log.size() != 1 || env.axi.hint_wr_err_log[0].addr < SURFACE_B0 ||
        env.axi.hint_wr_err_log[0].addr >= SURFACE_B0 + 40'(32 * tiles))
      tb_fail($sformatf("test setup: %0d hint write errors sent, the first at %s, planned one in view B's first surface",
                        env.axi.hint_wr_err_log.size(),
                        env.axi.hint_wr_err_log.size() ? hex40(env.axi.hint_wr_err_log[0].addr) : "none"));
    env.apb.read_expect(ADDR_HINT_STATUS, 32'h1, '1, {what, ": HINT_STATUS after the ring"});
    if (hint_reads_since(log_before) != 0)
      tb_fail($sformatf("%s: %0d hint reads with STALE set", what, hint_reads_since(log_before)));
    check_hint_counts(b[0], {what, ", last frame"}, 0);
    void'(check_hint_surface(SURFACE_A0, a[0], {what, ", view A frame 0"}));
    void'(check_hint_surface(SURFACE_B0, b[0], {what, ", view B frame 0"}));
    void'(check_hint_surface(SURFACE_A1, a[0], {what, ", view A frame 1"}));
    void'(check_hint_surface(SURFACE_B1, b[0], {what, ", view B frame 1"}));
    env.axi.arm_errors();

    // STALE cleared by software: each view reads its own surface again
    env.apb.write(ADDR_HINT_STATUS, 32'h1);
    env.apb.read_expect(ADDR_HINT_STATUS, 32'h0, '1, {what, ": HINT_STATUS after the clearing write"});
    for (int view = 0; view < 2; view++) begin
      queued_frame g[$];
      case_data v = view ? b[2] : a[2];
      bit [39:0] to = view ? SURFACE_B0 : SURFACE_A0;
      bit [39:0] from = view ? SURFACE_B1 : SURFACE_A1;
      string name = view ? "view B frame 2 after STALE was cleared" : "view A frame 2 after STALE was cleared";
      g.push_back(view_frame(v, v, name, rw, to, from));
      hint_access('{to}, '{from}, tiles);
      guard_with_hints(g, '{to}, tiles);
      env.axi.clear_write_log();
      log_before = env.axi.read_log.size();
      run_queue(g, entry, 0, name);
      entry = next_entry(entry);
      if (reads_in(from, tiles, log_before) == 0) tb_fail($sformatf("%s: no hint read", name));
      check_hint_counts(v, name);
      void'(check_hint_surface(to, v, name));
    end
    check_no_stray_hints(what);
  endtask

  // hint_read_error

  // hint read bursts of a frame in issue order: work tiles in walk order, rows of each in
  // increasing ty', split at 4 KiB boundaries
  function automatic void hint_bursts(fov_map map, bit [39:0] prev_base, ref axi_read_log_t bursts[$],
                                      ref int unsigned first_of[$]);
    bursts.delete();
    first_of.delete();
    foreach (map.work[k]) begin
      int unsigned tx = map.work[k].tx, ty = map.work[k].ty, r = map.work[k].rate;
      int unsigned x0 = (tx > 0) ? tx - 1 : 0;
      int unsigned x1 = (tx + r < map.width) ? tx + r : map.width - 1;
      int unsigned y0 = (ty > 0) ? ty - 1 : 0;
      int unsigned y1 = (ty + r < map.height) ? ty + r : map.height - 1;
      first_of.push_back(bursts.size());
      for (int unsigned y = y0; y <= y1; y++) begin
        bit [39:0] addr = prev_base + 40'(32 * (map.width * y + x0));
        int unsigned beats = x1 - x0 + 1;
        int unsigned room = (4096 - int'(addr[11:0])) / 32;
        if (beats > room) begin
          bursts.push_back('{AXI_ID_HINT, addr, int'(room) - 1, 0});
          bursts.push_back('{AXI_ID_HINT, addr + 40'(32 * room), int'(beats - room) - 1, 0});
        end else begin
          bursts.push_back('{AXI_ID_HINT, addr, int'(beats) - 1, 0});
        end
      end
    end
    first_of.push_back(bursts.size());
  endfunction

  // The case's made-up surface starts hinted rays past content, so the image shows which work
  // tiles read hints. A read error on one burst of one work tile, on all its beats or on its last
  // beat, must leave exactly that work tile's rays at t_near.
  task automatic test_hint_read_error();
    case_data c = get_case("CASE");
    longint unsigned fail[string];
    fov_map map;
    axi_read_log_t expected[$];
    int unsigned first_of[$];
    int fail_work = -1;
    if (c == null) return;
    if (!c.read_pairs({c.dir, "/read_errors.txt"}, fail) || !fail.exists("tx") || !fail.exists("ty")) begin
      tb_fail($sformatf("case %s: read_errors.txt missing or short", c.dir));
      return;
    end
    map = map_of(c);
    foreach (map.work[k]) if (map.work[k].tx == fail["tx"] && map.work[k].ty == fail["ty"]) fail_work = k;
    setup_check(fail_work >= 0, "the failing work tile is not in the walk");
    setup_check(c.hint_read && c.prev_hint.size() == c.tiles(), "the case does not read a preloaded surface");
    if (fail_count != 0) return;
    hint_bursts(map, c.prev_hint_base, expected, first_of);
    env.prepare(c);

    for (int run = 0; run < 2; run++) begin
      string what = run ? "hint read error on the last beat of a work tile's last burst" :
                          "hint read error on every beat of a work tile's first burst";
      int unsigned index = run ? first_of[fail_work + 1] - 1 : first_of[fail_work];
      int unsigned log_before = env.axi.read_log.size();
      int unsigned seen = 0, wrong = 0;
      place_hints(c.prev_hint_base, c.prev_hint);
      env.axi.arm_errors();
      env.axi.hint_rd_resp_at[index] = 2'b10;
      if (run) env.axi.hint_rd_beat_at[index] = expected[index].len;
      env.guard_surfaces(c);
      render_read_error(c, run == 1, what);
      env.apb.read_expect(ADDR_HINT_STATUS, 32'h0, '1, {what, ": HINT_STATUS"});

      // the bursts in the order of the rule, the failing one where it was planned
      foreach (env.axi.read_log[i]) begin
        if (i < log_before || env.axi.read_log[i].id != AXI_ID_HINT) continue;
        if (seen < expected.size() &&
            (env.axi.read_log[i].addr != expected[seen].addr || env.axi.read_log[i].len != expected[seen].len)) begin
          wrong++;
          if (wrong <= 4)
            $display("  hint read %0d at %s len %0d, expected %s len %0d", seen, hex40(env.axi.read_log[i].addr),
                     env.axi.read_log[i].len, hex40(expected[seen].addr), expected[seen].len);
        end
        seen++;
      end
      if (wrong != 0 || seen != expected.size())
        tb_fail($sformatf("%s: %0d hint reads, %0d of them out of the rule's order, expected %0d", what, seen, wrong,
                          expected.size()));
      if (env.axi.hint_rd_err_log.size() != 1 || env.axi.hint_rd_err_log[0].addr != expected[index].addr)
        tb_fail($sformatf("test setup: %0d failing hint reads, planned one at %s", env.axi.hint_rd_err_log.size(),
                          hex40(expected[index].addr)));
      env.axi.arm_errors();
    end
  endtask

  // A frame with a failing hint read, ERR_HINT_READ enabled alone or masked behind FRAME_DONE.
  // irq_o must rise for the error only while it is enabled, and drop with the clearing write.
  task automatic render_read_error(case_data c, bit masked, string what);
    bit [31:0] enable = masked ? irq_bit(IRQ_FRAME_DONE) : bit_of(IRQ_HINT_READ);
    bit [31:0] both = irq_bit(IRQ_FRAME_DONE) | bit_of(IRQ_HINT_READ);
    bit [31:0] irq;
    longint deadline;
    env.apb.write(REG_IRQ_ENABLE, enable);
    env.clear_surfaces(c);
    env.hint_windows(c);
    env.start_frame();
    if (env.ctl.irq !== 1'b0) tb_fail($sformatf("%s: irq_o high at the start", what));
    deadline = env.frame_start_cycle + longint'(env.frame_timeout(c));
    while (env.ctl.irq !== 1'b1 && env.now() < deadline) env.cycles(1);
    if (env.ctl.irq !== 1'b1) begin
      tb_fail($sformatf("%s: irq_o low %0d cycles after the start, IRQ_ENABLE 0x%04h", what, env.frame_timeout(c),
                        enable));
      return;
    end
    if (env.axi.hint_rd_err_log.size() == 0)
      tb_fail($sformatf("%s: irq_o high before the failing hint read was issued", what));
    env.apb.read(REG_IRQ_STATUS, irq);

    if (!masked) begin
      if (!irq[IRQ_HINT_READ])
        tb_fail($sformatf("%s: irq_o high with IRQ_STATUS %s, only ERR_HINT_READ enabled", what, irq_names(irq)));
    end else begin
      // both set bits masked, then ERR_HINT_READ enabled alone
      if (irq != both)
        tb_fail($sformatf("%s: irq_o rose with IRQ_STATUS %s, expected FRAME_DONE and ERR_HINT_READ", what,
                          irq_names(irq)));
      env.apb.write(REG_IRQ_ENABLE, IRQ_ALL & ~both);
      env.cycles(2);
      if (env.ctl.irq !== 1'b0) tb_fail($sformatf("%s: irq_o high with ERR_HINT_READ set and masked", what));
      env.apb.write(REG_IRQ_ENABLE, bit_of(IRQ_HINT_READ));
      env.cycles(2);
      if (env.ctl.irq !== 1'b1) tb_fail($sformatf("%s: irq_o low once ERR_HINT_READ was enabled", what));
      env.apb.write(REG_IRQ_ENABLE, enable);
    end

    env.wait_frame(c, env.frame_timeout(c), bit_of(IRQ_HINT_READ), what);
    env.cycles(2);
    if (env.ctl.irq !== 1'b0) tb_fail($sformatf("%s: irq_o high after the clearing write", what));
    void'(env.sb.compare(c, what));
    env.report_frame(what);
    env.apb.read_expect(REG_STATUS, 32'hC, '1, {what, ": STATUS after the frame"});
  endtask

  // hint_reg_race

  // a frame through CTRL with one register written by the transfer just before the start write,
  // or just after it
  task automatic race_ctrl(case_data expected, bit [11:0] addr, bit [31:0] value, bit after, bit [39:0] read_base,
                           string what);
    bit [31:0] irq;
    int unsigned log_before;
    env.apb.write(REG_IRQ_ENABLE, irq_bit(IRQ_SCENE_DONE) | irq_bit(IRQ_FRAME_DONE));
    env.clear_surfaces(expected);
    env.hint_windows(expected);
    env.guard_surfaces(expected);
    if (expected.hint_read) begin
      env.axi.hint_windows_off();
      env.axi.hint_write_window(expected.hint_base, longint'(expected.tiles()) * 32);
      env.axi.hint_read_window(read_base, longint'(expected.tiles()) * 32);
    end
    log_before = env.axi.read_log.size();
    if (!after) env.apb.write(addr, value);
    env.start_frame();
    if (after) env.apb.write(addr, value);
    env.wait_frame(expected, env.frame_timeout(expected), 0, what);
    void'(env.sb.compare(expected, what));
    if (expected.hint_read != (reads_in(read_base, expected.tiles(), log_before) > 0))
      tb_fail($sformatf("%s: %0d hint reads at %s, the frame must %s", what, reads_in(read_base, expected.tiles(), log_before),
                        hex40(read_base), expected.hint_read ? "read" : "read none"));
    check_hint_counts(expected, what, expected.hint_read);
  endtask

  // A frame takes a shadowed hint register written before its start, and leaves one written
  // after it to the next frame. Frames through CTRL race with the neighbouring transfers, queued
  // frames at version 3 with writes one cycle before, in and after the accept cycle, which they
  // must ignore. STALE is raced by a clearing write around a queued accept and by a write error
  // on the last response of the frame before. Each test runs one share of the races: start the
  // frames through CTRL, ctrl, margin, floor and prev the queued races on one register each, and
  // stale the races on STALE.
  task automatic test_hint_reg_race(string share);
    case_data first = get_case("CASE");
    case_data floored = get_case("CASE_FLOOR");
    case_data a[$];
    int offsets[3] = '{-1, 0, 1};
    bit [31:0] rw, wo;
    int unsigned entry = 0, tiles, status_wait, wait_cycles;
    if (first == null || floored == null) return;
    sequence_of(first, 3, a);
    check_view(a, "view A");
    same_scene(first, floored);
    setup_check(floored.hint_write && !floored.hint_read && floored.exp_rgba != a[0].exp_rgba,
                "the floored case does not differ from the view's first frame");
    if (fail_count != 0) return;
    tiles = first.tiles();
    rw = a[1].reg_value(ADDR_HINT_CTRL, CTRL_RESET);
    wo = a[0].reg_value(ADDR_HINT_CTRL, CTRL_RESET);
    env.prepare(first);
    env.write_case_regs(a[1]);
    place_hints(SURFACE_A0, a[0].exp_hint);
    place_hints(SURFACE_COPY, a[0].exp_hint);

    if (share == "start") begin
      race_through_ctrl(a, floored, rw, wo);
      return;
    end
    if (!(share inside {"ctrl", "margin", "floor", "prev", "stale"})) begin
      tb_fail($sformatf("test setup: no share of the races named %s", share));
      return;
    end

    // queued frames take every hint value from their descriptor
    frames.delete();
    write_hint_regs(wo, SURFACE_A1, SURFACE_A0);
    set_case_hints(a[0], 0, 1, SURFACE_A1, SURFACE_A0);
    setup_ring(entry);
    env.apb.write(REG_IRQ_ENABLE, IRQ_ALL);
    write_timing(ADDR_HINT_CTRL, wo, wait_cycles);
    write_timing(ADDR_HINT_STATUS, 32'h0, status_wait);
    hint_access('{SURFACE_A0, SURFACE_A1}, '{SURFACE_A0, SURFACE_A1}, tiles);
    measure_counter_offset(a[0]);
    fixed_fetch_pace(1);
    env.apb.write(REG_DQ_CTRL, dq_ctrl_value(VERSION_HINT));
    measure_start_latency(view_frame(a[0], a[0], "frame for the timing", wo, SURFACE_A0, SURFACE_A1), entry);
    place_hints(SURFACE_A0, a[0].exp_hint);
    setup_check(start_latency > longint'(wait_cycles) + 2 && start_latency > longint'(status_wait) + 2,
                "the frame starts too soon after DQ_PROD to race a write");
    begin
      bit [11:0] addrs[4] = '{ADDR_HINT_CTRL, ADDR_MARGIN, ADDR_ALPHA_FLOOR, ADDR_PREV_LO};
      bit [31:0] olds[4] = '{CTRL_RESET, MARGIN_RESET, 0, SURFACE_COPY[31:0]};
      bit [31:0] news[4] = '{CTRL_RESET | CTRL_READ | CTRL_WRITE, 32'hFF_FFFF, floored.reg_value(ADDR_ALPHA_FLOOR, 0),
                             SURFACE_COPY[31:0] + 32'h1_0000};
      string shares[4] = '{"ctrl", "margin", "floor", "prev"};
      foreach (addrs[r])
        if (shares[r] == share) foreach (offsets[k]) begin
          string what = $sformatf("register 0x%03h written %0d cycles from a queued accept cycle", addrs[r], offsets[k]);
          queued_frame one = view_frame(a[1], a[1], "first frame", rw, SURFACE_A1, SURFACE_A0);
          queued_frame two = view_frame(a[2], a[2], "second frame", rw, SURFACE_A0, SURFACE_A1);
          int unsigned log_before = env.axi.read_log.size();
          env.axi.clear_write_log();
          guard_with_hints('{one, two}, '{SURFACE_A0, SURFACE_A1}, tiles);
          race_pair(one, two, entry, addrs[r], olds[r], news[r], offsets[k], wait_cycles, what);
          if (reads_in(SURFACE_A0, tiles, log_before) == 0 || reads_in(SURFACE_A1, tiles, log_before) == 0)
            tb_fail($sformatf("%s: %0d hint reads of the first frame and %0d of the second", what,
                              reads_in(SURFACE_A0, tiles, log_before), reads_in(SURFACE_A1, tiles, log_before)));
          void'(check_hint_surface(SURFACE_A0, a[2], {what, ", second frame"}));
          void'(check_hint_surface(SURFACE_A1, a[1], {what, ", first frame"}));
          check_hint_counts(a[2], {what, ", second frame"});
          env.apb.write(addrs[r], olds[r]);
        end
    end

    // STALE cleared around a queued accept: a clearing write that lands before it lets the frame read
    if (share == "stale") foreach (offsets[k]) begin
      string what = $sformatf("STALE cleared %0d cycles from a queued accept cycle", offsets[k]);
      queued_frame one, two;
      int unsigned log_before;
      set_stale(a[0], what);
      one = view_frame(a[1], (offsets[k] < 0) ? a[1] : a[0], "first frame", rw, SURFACE_A1, SURFACE_A0);
      two = view_frame(a[2], a[2], "second frame", rw, SURFACE_A0, SURFACE_A1);
      env.axi.clear_write_log();
      hint_access('{SURFACE_A0, SURFACE_A1}, '{SURFACE_A0, SURFACE_A1}, tiles);
      guard_with_hints('{one, two}, '{SURFACE_A0, SURFACE_A1}, tiles);
      log_before = env.axi.read_log.size();
      race_pair(one, two, entry, ADDR_HINT_STATUS, 32'h0, 32'h1, offsets[k], status_wait, what);
      if ((reads_in(SURFACE_A0, tiles, log_before) > 0) != (offsets[k] < 0))
        tb_fail($sformatf("%s: first frame read %0d hint bursts", what, reads_in(SURFACE_A0, tiles, log_before)));
      if (reads_in(SURFACE_A1, tiles, log_before) == 0) tb_fail($sformatf("%s: second frame read no hints", what));
      void'(check_hint_surface(SURFACE_A1, a[1], {what, ", first frame"}));
      void'(check_hint_surface(SURFACE_A0, a[2], {what, ", second frame"}));
      check_hint_counts(a[2], {what, ", second frame"});
    end
    fixed_fetch_pace(0);

    // STALE set by an error on the last write response before a queued accept
    if (share == "stale") begin
      string what = "STALE set by the last write response of the frame before";
      queued_frame one = view_frame(a[1], a[1], "first frame, its last hint write failing", rw, SURFACE_A1, SURFACE_A0);
      queued_frame two = view_frame(a[2], a[0], "second frame", rw, SURFACE_A0, SURFACE_A1);
      int unsigned log_before = env.axi.read_log.size();
      env.axi.clear_write_log();
      guard_with_hints('{one, two}, '{SURFACE_A0, SURFACE_A1}, tiles);
      put(one, entry);
      put(two, next_entry(entry));
      wait_engine_idle(what);
      env.axi.arm_errors();
      env.axi.hint_wr_resp_at[tiles - 1] = 2'b10;
      arm_b_hold(3 * tiles);
      watch_begin();
      env.apb.write(REG_DQ_PROD, next_entry(entry, 2));
      wait_last_b();
      release_b(env.now() + 3);
      env.axi.b_hold = 0;
      finish_with('{one, two}, next_entry(entry, 2), irq_bit(IRQ_ERR_AXI_WRITE), what);
      if (reads_in(SURFACE_A1, tiles, log_before) != 0)
        tb_fail($sformatf("%s: the second frame read %0d hint bursts", what, reads_in(SURFACE_A1, tiles, log_before)));
      void'(check_hint_surface(SURFACE_A0, a[0], {what, ", second frame"}));
      check_hint_counts(a[0], {what, ", second frame"}, 0);
      env.apb.read_expect(ADDR_HINT_STATUS, 32'h1, '1, {what, ": HINT_STATUS"});
      env.axi.arm_errors();
      entry = next_entry(entry, 2);
    end
    env.apb.write(REG_DQ_CTRL, 0);
    env.apb.write(ADDR_HINT_STATUS, 32'h1);
    check_no_stray_hints("hint register races");
  endtask

  task automatic race_through_ctrl(case_data a[$], case_data floored, bit [31:0] rw, bit [31:0] wo);
    // HINT_CTRL from writing alone to reading and writing
    write_hint_regs(wo, SURFACE_A1, SURFACE_A0);
    set_case_hints(a[1], 1, 1, SURFACE_A1, SURFACE_A0);
    race_ctrl(a[1], ADDR_HINT_CTRL, rw, 0, SURFACE_A0, "HINT_CTRL READ set just before the start");
    write_hint_regs(wo, SURFACE_A1, SURFACE_A0);
    set_case_hints(a[0], 0, 1, SURFACE_A1, SURFACE_A0);
    race_ctrl(a[0], ADDR_HINT_CTRL, rw, 1, SURFACE_A0, "HINT_CTRL READ set just after the start");
    set_case_hints(a[1], 1, 1, SURFACE_A1, SURFACE_A0);
    race_ctrl(a[1], REG_IRQ_ENABLE, irq_bit(IRQ_SCENE_DONE) | irq_bit(IRQ_FRAME_DONE), 1, SURFACE_A0,
              "frame after the one that HINT_CTRL was set behind");

    // MARGIN at 0xFFFFFF starts every ray at grid point 0
    set_case_hints(a[0], 1, 1, SURFACE_A1, SURFACE_A0);
    race_ctrl(a[0], ADDR_MARGIN, 32'hFF_FFFF, 0, SURFACE_A0, "MARGIN 0xFFFFFF just before the start");
    env.apb.write(ADDR_MARGIN, a[1].reg_value(ADDR_MARGIN, MARGIN_RESET));
    set_case_hints(a[1], 1, 1, SURFACE_A1, SURFACE_A0);
    race_ctrl(a[1], ADDR_MARGIN, 32'hFF_FFFF, 1, SURFACE_A0, "MARGIN 0xFFFFFF just after the start");
    env.apb.write(ADDR_MARGIN, a[1].reg_value(ADDR_MARGIN, MARGIN_RESET));

    // ALPHA_FLOOR on a frame that only writes hints
    write_hint_regs(wo, SURFACE_A1, SURFACE_A0);
    set_case_hints(floored, 0, 1, SURFACE_A1, SURFACE_A0);
    race_ctrl(floored, ADDR_ALPHA_FLOOR, floored.reg_value(ADDR_ALPHA_FLOOR, 0), 0, SURFACE_A0,
              "ALPHA_FLOOR set just before the start");
    env.apb.write(ADDR_ALPHA_FLOOR, 0);
    set_case_hints(a[0], 0, 1, SURFACE_A1, SURFACE_A0);
    race_ctrl(a[0], ADDR_ALPHA_FLOOR, floored.reg_value(ADDR_ALPHA_FLOOR, 0), 1, SURFACE_A0,
              "ALPHA_FLOOR set just after the start");
    env.apb.write(ADDR_ALPHA_FLOOR, 0);

    // PREV_HINT_BASE between two surfaces of the same contents, told apart by the read windows
    write_hint_regs(rw, SURFACE_A1, SURFACE_COPY);
    set_case_hints(a[1], 1, 1, SURFACE_A1, SURFACE_A0);
    race_ctrl(a[1], ADDR_PREV_LO, SURFACE_A0[31:0], 0, SURFACE_A0, "PREV_HINT_BASE moved just before the start");
    write_hint_regs(rw, SURFACE_A1, SURFACE_COPY);
    set_case_hints(a[1], 1, 1, SURFACE_A1, SURFACE_COPY);
    race_ctrl(a[1], ADDR_PREV_LO, SURFACE_A0[31:0], 1, SURFACE_COPY, "PREV_HINT_BASE moved just after the start");
  endtask

  task automatic finish_with(queued_frame f[$], int unsigned last, bit [31:0] extra_irq, string what);
    bit [31:0] need = irq_bit(IRQ_FRAME_DONE) | irq_bit(IRQ_QUEUE_EMPTY) | extra_irq;
    watch(last, need, 0, queue_timeout(0, 0) + f.size() * env.frame_timeout(f[0].c), what);
    wait_engine_idle(what);
    settle(300, need, what);
    expect_count(IRQ_FRAME_DONE, f.size(), what);
    foreach (f[k]) void'(check_frame(f[k], what));
    check_last_counts(f[f.size() - 1], what);
  endtask

  // a frame through CTRL that only writes hints, to a scratch surface, with an error on its first
  // hint burst, which leaves STALE set
  task automatic set_stale(case_data c, string what);
    bit [31:0] status;
    bit [39:0] hint_base = c.hint_base, prev_base = c.prev_hint_base;
    bit read = c.hint_read, write = c.hint_write;
    bit [31:0] ctrl;
    env.apb.read(ADDR_HINT_CTRL, ctrl);
    env.apb.write(REG_DQ_CTRL, 0);
    write_hint_regs(CTRL_RESET | CTRL_WRITE, SURFACE_COPY + 40'h1_0000, SURFACE_A0);
    set_case_hints(c, 0, 1, SURFACE_COPY + 40'h1_0000, SURFACE_A0);
    env.axi.arm_errors();
    env.axi.hint_wr_resp_at[0] = 2'b10;
    env.guard_surfaces(c);
    env.render(c, {what, ", frame that sets STALE"}, 0, irq_bit(IRQ_ERR_AXI_WRITE));
    env.axi.arm_errors();
    env.apb.read(ADDR_HINT_STATUS, status);
    setup_check(status == 32'h1, "the hint write error left STALE clear");
    set_case_hints(c, read, write, hint_base, prev_base);
    env.apb.write(ADDR_HINT_CTRL, ctrl);
    env.apb.write(REG_DQ_CTRL, dq_ctrl_value(VERSION_HINT));
  endtask

  // reset_hint_frame

  // Reset from the flop in a hinted frame while hint reads wait on a long read latency, then an
  // APB read and a frame start, or the start alone, in the first cycle out of reset. The start is
  // refused for want of a scene, the hint registers read their reset values, and the frame after
  // a reload is exact.
  task automatic test_reset_hint_frame();
    case_data first = get_case("CASE");
    case_data a[$];
    bit [11:0] addrs[10] = '{ADDR_HINT_CTRL, ADDR_MARGIN, ADDR_ALPHA_FLOOR, ADDR_HINT_LO, ADDR_HINT_HI, ADDR_PREV_LO,
                             ADDR_PREV_HI, ADDR_PERF_HINTED, ADDR_PERF_SKIPPED, ADDR_HINT_STATUS};
    bit [31:0] resets[10] = '{CTRL_RESET, MARGIN_RESET, 0, 0, 0, 0, 0, 0, 0, 0};
    if (first == null) return;
    sequence_of(first, 3, a);
    check_view(a, "view A");
    if (fail_count != 0) return;
    env.mlp.set_latency("reset");
    env.mlp.reset_with_block = 0;
    env.prepare(first);
    for (int step = 0; step < 2; step++) begin
      string what = step == 0 ? "reset in a hinted frame, read first" : "reset in a hinted frame, frame start first";
      longint released;
      int unsigned late = 0, outstanding;
      longint deadline;
      env.write_case_regs(a[1]);
      write_hint_regs(a[1].reg_value(ADDR_HINT_CTRL, CTRL_RESET), SURFACE_A1, SURFACE_A0);
      place_hints(SURFACE_A0, a[0].exp_hint);
      set_case_hints(a[1], 1, 1, SURFACE_A1, SURFACE_A0);
      env.clear_surfaces(a[1]);
      env.hint_windows(a[1]);
      env.guard_surfaces(a[1]);
      env.axi.set_latency(1000, 1200, 1, 20);
      env.start_frame();

      // The reader fetched every hint of a 4x4 frame in one burst of reads at short latency, so the
      // reads are slowed until a later wave of them is still out while the first rays reach the MLP.
      deadline = env.now() + 100_000;
      while (!(env.axi.reads_outstanding(AXI_ID_HINT) > 0 && env.mlp.count_outstanding() >= 32) && env.now() < deadline)
        env.cycles(1);
      outstanding = env.axi.reads_outstanding(AXI_ID_HINT);
      setup_check(outstanding > 0 && env.mlp.count_outstanding() >= 32,
                  "no cycle with hint reads and MLP requests outstanding at once");
      $display("%s: reset with %0d hint reads, %0d MLP requests and %0d AXI writes outstanding", what, outstanding,
               env.mlp.count_outstanding(), env.axi.writes_out);
      env.reset_block(6, 0);
      released = env.now();
      env.axi.set_timing("default");
      if (step == 0) begin
        access_after_release(what);
        env.apb.write(REG_CTRL, 32'h1);
      end else begin
        start_at_release(what);
      end
      env.cycles(20);
      env.expect_irq(irq_bit(IRQ_ERR_NO_SCENE), {what, ": frame start out of reset"});
      env.apb.read_expect(REG_STATUS, 32'h8, '1, {what, ": STATUS"});
      foreach (addrs[i])
        env.apb.read_expect(addrs[i], resets[i], '1, $sformatf("%s: register 0x%03h after reset", what, addrs[i]));
      env.apb.read_expect(ADDR_ID, 32'h4654_4205, '1, {what, ": ID"});
      env.wait_quiet_window();
      if (env.mlp.stale_left != 0)
        tb_fail($sformatf("test setup: %0d stale MLP responses left after the quiet window", env.mlp.stale_left));
      env.apb.read_expect(REG_IRQ_STATUS, 32'h0, '1, {what, ": stale MLP responses in the quiet window"});
      foreach (env.axi.write_log[i]) if (env.axi.write_log[i].cycle > released) late++;
      foreach (env.axi.read_log[i]) if (env.axi.read_log[i].cycle > released) late++;
      if (late != 0) tb_fail($sformatf("%s: %0d bursts after the reset", what, late));

      // the same frame after a reload
      env.write_case_regs(a[1]);
      env.scene_load();
      write_hint_regs(a[1].reg_value(ADDR_HINT_CTRL, CTRL_RESET), SURFACE_A1, SURFACE_A0);
      env.guard_surfaces(a[1]);
      env.render(a[1], {what, ", frame after it"});
      check_hint_counts(a[1], {what, ", frame after it"});
    end
  endtask

endclass
