class ftb_hint_race_tests extends ftb_hint_err_tests;

  localparam bit [11:0] ADDR_PERF_TILES = 12'h158;

  // surfaces that HINT_BASE and PREV_HINT_BASE move to during a frame, high bytes and
  // HINT_BASE_LO changed, PREV_HINT_BASE_LO kept
  localparam bit [39:0] MOVED_WRITE = 40'h35_0026_0000;
  localparam bit [39:0] MOVED_READ  = {8'h36, SURFACE_A0[31:0]};

  // cycles each hint write response is held while PERF_TILES is polled
  localparam int unsigned HINT_B_HOLD = 100;

  localparam string RACE_TESTS[4] = '{"hint_base_shadow", "hint_stale_mid_read", "hint_read_error_wide",
                                      "hint_perf_tiles"};

  function new(ftb_env env);
    super.new(env);
  endfunction

  virtual function bit owns(string name);
    return name inside {RACE_TESTS} || super.owns(name);
  endfunction

  virtual function longint unsigned watchdog(string name);
    if (name inside {RACE_TESTS}) return 64'd8_000_000;
    return super.watchdog(name);
  endfunction

  virtual task hint_dispatch(string name, output bit known);
    known = 1;
    case (name)
      "hint_base_shadow":     test_hint_base_shadow();
      "hint_stale_mid_read":  test_hint_stale_mid_read();
      "hint_read_error_wide": test_hint_read_error_wide();
      "hint_perf_tiles":      test_hint_perf_tiles();
      default:                super.hint_dispatch(name, known);
    endcase
  endtask

  function automatic int unsigned hint_writes_after(longint cycle);
    int unsigned count = 0;
    foreach (env.axi.write_log[i]) if (env.axi.write_log[i].len == 0 && env.axi.write_log[i].cycle > cycle) count++;
    return count;
  endfunction

  // hint_base_shadow

  // HINT_BASE_LO, HINT_BASE_HI and PREV_HINT_BASE_HI written right after the accept of a frame that
  // reads and writes hints. Reads are slowed so that most of them are issued after the writes have
  // landed. The frame keeps its own surfaces, and the next frame takes the moved ones.
  task automatic test_hint_base_shadow();
    case_data first = get_case("CASE");
    case_data a[$];
    bit [31:0] rw;
    int unsigned tiles, log_before;
    longint moved;
    string what = "hint surfaces moved right after the accept";
    if (first == null) return;
    sequence_of(first, 3, a);
    check_view(a, "view");
    if (fail_count != 0) return;
    tiles = first.tiles();
    rw = a[1].reg_value(ADDR_HINT_CTRL, CTRL_RESET);
    env.prepare(first);
    env.write_case_regs(a[1]);
    place_hints(SURFACE_A0, a[0].exp_hint);
    write_hint_regs(rw, SURFACE_A1, SURFACE_A0);
    set_case_hints(a[1], 1, 1, SURFACE_A1, SURFACE_A0);

    // frame 1 with its surfaces moved behind it
    env.axi.set_latency(LONG_LAT_MIN, LONG_LAT_MAX, 1, 20);
    env.apb.write(REG_IRQ_ENABLE, irq_bit(IRQ_SCENE_DONE) | irq_bit(IRQ_FRAME_DONE));
    env.clear_surfaces(a[1]);
    env.hint_windows(a[1]);
    env.guard_surfaces(a[1]);
    log_before = env.axi.read_log.size();
    env.start_frame();
    env.apb.write(ADDR_PREV_HI, {24'h0, MOVED_READ[39:32]});
    env.apb.write(ADDR_HINT_LO, MOVED_WRITE[31:0]);
    env.apb.write(ADDR_HINT_HI, {24'h0, MOVED_WRITE[39:32]});
    moved = env.apb.done_cycle;
    env.wait_frame(a[1], env.frame_timeout(a[1]), 0, what);
    void'(env.sb.compare(a[1], what));
    check_hint_reads(a[1], log_before, what);
    env.apb.read_expect(ADDR_HINT_STATUS, 32'h0, '1, {what, ": HINT_STATUS"});
    setup_check(hint_reads_since(log_before, moved) > 0, "no hint read issued after the surfaces moved");
    setup_check(hint_writes_after(moved) == tiles, "a hint write issued before the surfaces moved");
    $display("%s: %0d hint reads and %0d hint writes after the last register write", what,
             hint_reads_since(log_before, moved), hint_writes_after(moved));
    env.apb.read_expect(ADDR_HINT_LO, MOVED_WRITE[31:0], '1, {what, ": HINT_BASE_LO"});
    env.apb.read_expect(ADDR_HINT_HI, {24'h0, MOVED_WRITE[39:32]}, '1, {what, ": HINT_BASE_HI"});
    env.apb.read_expect(ADDR_PREV_LO, SURFACE_A0[31:0], '1, {what, ": PREV_HINT_BASE_LO"});
    env.apb.read_expect(ADDR_PREV_HI, {24'h0, MOVED_READ[39:32]}, '1, {what, ": PREV_HINT_BASE_HI"});

    // frame 2 from the registers as frame 1 left them, reading a copy of frame 1's surface
    env.axi.set_timing("default");
    what = "frame after the surfaces moved";
    place_hints(MOVED_READ, a[1].exp_hint);
    set_case_hints(a[2], 1, 1, MOVED_WRITE, MOVED_READ);
    env.guard_surfaces(a[2]);
    log_before = env.axi.read_log.size();
    env.render(a[2], what);
    check_hint_reads(a[2], log_before, what);
    if (reads_in(MOVED_READ, tiles, log_before) == 0) tb_fail($sformatf("%s: no hint read of the moved surface", what));
    check_hint_counts(a[2], what);
  endtask

  // hint_stale_mid_read

  // An error on the first hint write of a 16x16 frame reading at a long read latency sets STALE
  // while most of the frame's hint reads are still to come. The frame keeps reading, so its image
  // is the model's hinted one, which the made-up surface makes differ from the unhinted one. The
  // next frame with READ set reads nothing and is the model's frame under STALE.
  task automatic test_hint_stale_mid_read();
    case_data c = get_case("CASE");
    case_data plain = get_case("CASE_B");
    hint_read_t expected[$];
    axi_read_log_t seen[$];
    longint first_read[int];
    int unsigned differ[$];
    bit [31:0] rw;
    longint stale_at = -1;
    int unsigned tiles, log_before, late = 0, late_shown = 0;
    string what = "hint write error on the first hint burst of a reading frame";
    if (c == null || plain == null) return;
    same_scene(c, plain);
    tiles = c.tiles();
    rw = c.reg_value(ADDR_HINT_CTRL, CTRL_RESET);
    setup_check(c.tiles_x == 16 && c.tiles_y == 16, "the case is not 16x16 tiles");
    setup_check(c.hint_read && c.hint_write && c.prev_hint.size() == tiles, "the case does not read a preloaded surface");
    setup_check(c.counts["hinted"] > 0, "the model hints no ray of the reading frame");
    setup_check(!plain.hint_read && plain.hint_write && plain.reg_value(ADDR_HINT_CTRL, CTRL_RESET)[0],
                "the second case is not a frame with READ set that reads nothing");
    for (int unsigned n = 0; n < tiles; n++)
      for (int unsigned k = 0; k < RGBA_TILE_BEATS; k++)
        if (c.exp_rgba[RGBA_TILE_BEATS * n + k] != plain.exp_rgba[RGBA_TILE_BEATS * n + k]) begin
          differ.push_back(n);
          break;
        end
    setup_check(differ.size() > 0, "the hinted image equals the unhinted one");
    if (fail_count != 0) return;

    env.prepare(c);
    place_hints(SURFACE_A0, c.prev_hint);
    write_hint_regs(rw, SURFACE_A1, SURFACE_A0);
    set_case_hints(c, 1, 1, SURFACE_A1, SURFACE_A0);
    env.guard_surfaces(c);
    env.axi.set_latency(LONG_LAT_MIN, LONG_LAT_MAX, 1, 20);
    env.axi.arm_errors();
    env.axi.hint_wr_resp_at[0] = 2'b10;
    log_before = env.axi.read_log.size();
    env.render(c, what, 0, irq_bit(IRQ_ERR_AXI_WRITE));
    env.apb.read_expect(ADDR_HINT_STATUS, 32'h1, '1, {what, ": HINT_STATUS"});
    check_hint_reads(c, log_before, what);

    // the failing response, and the reads issued after it
    foreach (env.axi.b_log[i])
      if (env.axi.b_log[i].resp != 2'b00) begin
        if (stale_at < 0) stale_at = env.axi.b_log[i].cycle;
        setup_check(env.axi.b_log[i].addr >= SURFACE_A1 && env.axi.b_log[i].addr < SURFACE_A1 + 40'(32 * tiles),
                    "an error response outside the hint surface");
      end
    setup_check(env.axi.hint_wr_err_log.size() == 1 && stale_at >= 0, "the planned hint write error was not sent");
    setup_check(hint_reads_since(log_before, stale_at) > 0, "no hint read issued after STALE was set");

    // work tiles whose every read came after STALE, and whose image shows the hints
    expected_hint_reads(c, expected);
    for (int unsigned i = log_before; i < env.axi.read_log.size(); i++)
      if (env.axi.read_log[i].id == AXI_ID_HINT) seen.push_back(env.axi.read_log[i]);
    foreach (seen[i]) begin
      if (i >= expected.size()) break;
      if (!first_read.exists(expected[i].work) || seen[i].cycle < first_read[expected[i].work])
        first_read[expected[i].work] = seen[i].cycle;
    end
    begin
      fov_map map = frame_map(c);
      foreach (map.work[k])
        if (first_read.exists(k) && first_read[k] > stale_at && map.work[k].ty * c.tiles_x + map.work[k].tx inside {differ}) begin
          late++;
          if (late_shown++ < 4)
            $display("%s: work tile (%0d,%0d) read after STALE was set, its image differs without hints", what,
                     map.work[k].tx, map.work[k].ty);
        end
    end
    $display("%s: STALE set at cycle %0d, %0d hint reads after it, %0d work tiles read after it with hinted pixels", what,
             stale_at, hint_reads_since(log_before, stale_at), late);
    setup_check(late > 0, "no work tile read after STALE was set has an image that hints change");
    env.axi.arm_errors();

    // READ set under STALE: no hint read at all
    what = "frame with READ set under STALE";
    write_hint_regs(rw, SURFACE_B0, SURFACE_A1);
    set_case_hints(plain, 0, 1, SURFACE_B0, SURFACE_A1);
    env.guard_surfaces(plain);
    log_before = env.axi.read_log.size();
    env.render(plain, what);
    if (hint_reads_since(log_before) != 0)
      tb_fail($sformatf("%s: %0d hint reads", what, hint_reads_since(log_before)));
    check_hint_counts(plain, what, 0);
    env.apb.read_expect(ADDR_HINT_STATUS, 32'h1, '1, {what, ": HINT_STATUS"});
    env.apb.write(ADDR_HINT_STATUS, 32'h1);
    env.apb.read_expect(ADDR_HINT_STATUS, 32'h0, '1, {what, ": HINT_STATUS after the clearing write"});
    env.axi.set_timing("default");
  endtask

  // hint_read_error_wide

  // The work tiles of read_errors.txt, tx0/ty0 and tx1/ty1, whose hint reads fail. The first
  // must read a row split at a 4 KiB boundary.
  function automatic bit failing_work(case_data c, fov_map map, ref int work[2]);
    longint unsigned fail[string];
    if (!c.read_pairs({c.dir, "/read_errors.txt"}, fail)) begin
      tb_fail($sformatf("case %s: read_errors.txt missing", c.dir));
      return 0;
    end
    for (int k = 0; k < 2; k++) begin
      string tx = $sformatf("tx%0d", k), ty = $sformatf("ty%0d", k);
      work[k] = -1;
      if (!fail.exists(tx) || !fail.exists(ty)) begin
        tb_fail($sformatf("case %s: read_errors.txt has no %s or %s", c.dir, tx, ty));
        return 0;
      end
      foreach (map.work[w]) if (map.work[w].tx == fail[tx] && map.work[w].ty == fail[ty]) work[k] = w;
      setup_check(work[k] >= 0, $sformatf("failing work tile %0d is not in the walk", k));
    end
    return work[0] >= 0 && work[1] >= 0 && work[0] != work[1];
  endfunction

  // the hint bursts since log_before against the rule, and the failing ones where they were planned
  function automatic void check_failing_reads(axi_read_log_t expected[$], int unsigned planned[$],
                                              int unsigned log_before, string what);
    int unsigned seen = 0, wrong = 0;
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
    if (env.axi.hint_rd_err_log.size() != planned.size())
      tb_fail($sformatf("test setup: %0d failing hint reads, planned %0d", env.axi.hint_rd_err_log.size(), planned.size()));
    else
      foreach (planned[i])
        if (env.axi.hint_rd_err_log[i].addr != expected[planned[i]].addr)
          tb_fail($sformatf("test setup: failing hint read %0d at %s, planned %s", i,
                            hex40(env.axi.hint_rd_err_log[i].addr), hex40(expected[planned[i]].addr)));
  endfunction

  // Hint reads fail in two work tiles of a 129x1 frame, one of them on a row split at 4 KiB, first
  // in a frame from the registers and then in a version 3 descriptor's frame. The model's frame
  // gives exactly those work tiles' rays hint 0, and the case checks that this changes both.
  task automatic test_hint_read_error_wide();
    case_data c = get_case("CASE");
    fov_map map;
    axi_read_log_t expected[$];
    int unsigned first_of[$];
    int unsigned planned[$];
    int work[2];
    int unsigned split, entry = 0, tiles, log_before;
    queued_frame f;
    string what;
    if (c == null) return;
    map = map_of(c);
    if (!failing_work(c, map, work)) return;
    tiles = c.tiles();
    setup_check(c.hint_read && c.hint_write && c.prev_hint.size() == tiles, "the case does not read a preloaded surface");
    setup_check(c.prev_hint_base[11:0] == 0 && SURFACE_A0[11:0] == 0, "a hint surface is not 4 KiB aligned");
    hint_bursts(map, c.prev_hint_base, expected, first_of);
    split = first_of[work[0]];
    setup_check(first_of[work[0] + 1] - split == 2 && expected[split + 1].addr[11:0] == 0 &&
                expected[split].addr + 40'(32 * (expected[split].len + 1)) == expected[split + 1].addr,
                "the first failing work tile does not read a row split at 4 KiB");
    if (fail_count != 0) return;
    env.prepare(c);

    // from the registers: every beat after the split fails, and the last beat of the other work tile
    what = "hint reads failing after a 4 KiB split and on another work tile";
    env.load_prev_hints(c);
    env.axi.arm_errors();
    planned = '{split + 1, first_of[work[1] + 1] - 1};
    planned.sort();
    env.axi.hint_rd_resp_at[split + 1] = 2'b10;
    env.axi.hint_rd_resp_at[first_of[work[1] + 1] - 1] = 2'b10;
    env.axi.hint_rd_beat_at[first_of[work[1] + 1] - 1] = expected[first_of[work[1] + 1] - 1].len;
    env.guard_surfaces(c);
    log_before = env.axi.read_log.size();
    env.render(c, what, 0, bit_of(IRQ_HINT_READ));
    env.apb.read_expect(ADDR_HINT_STATUS, 32'h0, '1, {what, ": HINT_STATUS"});
    check_failing_reads(expected, planned, log_before, what);
    env.axi.arm_errors();

    // a version 3 descriptor's frame: the last beat before the split fails, and all of the other
    // work tile's first burst
    what = "hint reads failing before a 4 KiB split and on another work tile, queued";
    hint_bursts(map, SURFACE_A0, expected, first_of);
    setup_ring(entry);
    env.apb.write(REG_IRQ_ENABLE, IRQ_ALL);
    f = new_frame(c, "queued frame with failing hint reads", 0, 0, 1, VERSION_HINT);
    set_hint_words(f, c.reg_value(ADDR_HINT_CTRL, CTRL_RESET), c.reg_value(ADDR_MARGIN, MARGIN_RESET),
                   c.reg_value(ADDR_ALPHA_FLOOR, 0), SURFACE_A1, SURFACE_A0);
    place_hints(SURFACE_A0, c.prev_hint);
    hint_access('{SURFACE_A1}, '{SURFACE_A0}, tiles);
    guard_with_hints('{f}, '{SURFACE_A1}, tiles);
    env.axi.clear_write_log();
    env.axi.arm_errors();
    planned = '{split, first_of[work[1]]};
    planned.sort();
    env.axi.hint_rd_resp_at[split] = 2'b10;
    env.axi.hint_rd_beat_at[split] = expected[split].len;
    env.axi.hint_rd_resp_at[first_of[work[1]]] = 2'b10;
    log_before = env.axi.read_log.size();
    run_queue('{f}, entry, bit_of(IRQ_HINT_READ), what);
    void'(check_hint_surface(SURFACE_A1, c, what));
    check_hint_counts(c, what);
    env.apb.read_expect(ADDR_HINT_STATUS, 32'h0, '1, {what, ": HINT_STATUS"});
    check_failing_reads(expected, planned, log_before, what);
    env.axi.arm_errors();
    check_no_stray_hints(what);
  endtask

  // hint_perf_tiles

  // With hint writes on, a tile counts in PERF_TILES only once its color, depth and hint write
  // responses have all returned. Each hint response is held while PERF_TILES is polled. A read
  // returns the counter of its first access cycle, the cycle after its setup, so it may count the
  // responses taken at samples up to its setup cycle and no later ones.
  task automatic test_hint_perf_tiles();
    case_data c = get_case("CASE");
    longint color_at[], depth_at[], hint_at[];
    longint poll_at[$];
    bit [31:0] poll_value[$];
    bit [39:0] held_addr = '1;
    bit holding = 0, stop = 0, stopped = 0;
    longint hold_until = 0;
    int unsigned held = 0, tiles, over = 0, gaps = 0, backward = 0;
    string what = "PERF_TILES with hint write responses held";
    if (c == null) return;
    tiles = c.tiles();
    setup_check(c.hint_write && !c.hint_read, "the case's first frame does not write hints alone");
    if (fail_count != 0) return;
    env.prepare(c);
    write_hint_regs(c.reg_value(ADDR_HINT_CTRL, CTRL_RESET), SURFACE_A0, SURFACE_A1);
    set_case_hints(c, 0, 1, SURFACE_A0, SURFACE_A1);
    env.apb.write(REG_IRQ_ENABLE, irq_bit(IRQ_SCENE_DONE) | irq_bit(IRQ_FRAME_DONE));
    env.clear_surfaces(c);
    env.hint_windows(c);
    env.guard_surfaces(c);
    env.start_frame();

    // Responses return in order, so a held hint response keeps its own tile's color and depth
    // responses back and holds those of later tiles behind it. The hold is decided just after the
    // rising edge, when the memory model has taken the last response and not yet driven the next.
    fork
      begin
        while (!stop) begin
          @(posedge env.ctl.clk);
          #1;
          if (!holding && !env.axi.b_drv && env.axi.b_q.size() > 0 && env.axi.b_q[0].addr != held_addr &&
              env.axi.b_q[0].addr >= SURFACE_A0 && env.axi.b_q[0].addr < SURFACE_A0 + 40'(32 * tiles)) begin
            env.axi.b_hold = 1;
            env.axi.b_free = 0;
            env.axi.b_release_at = -1;
            held_addr = env.axi.b_q[0].addr;
            hold_until = env.now() + HINT_B_HOLD;
            holding = 1;
            held++;
          end else if (holding && env.now() >= hold_until) begin
            env.axi.b_hold = 0;
            holding = 0;
          end
        end
        env.axi.b_hold = 0;
        stopped = 1;
      end
    join_none
    while (env.ctl.irq !== 1'b1) begin
      bit [31:0] value;
      env.apb.read(ADDR_PERF_TILES, value);
      poll_at.push_back(env.apb.setup_cycle);
      poll_value.push_back(value);
    end
    stop = 1;
    wait (stopped);
    env.wait_frame(c, env.frame_timeout(c), 0, what);
    void'(env.sb.compare(c, what));
    env.apb.read_expect(ADDR_PERF_TILES, tiles, '1, {what, ": PERF_TILES after the frame"});

    // the sample cycle of each tile's three responses
    color_at = new[tiles];
    depth_at = new[tiles];
    hint_at = new[tiles];
    for (int unsigned n = 0; n < tiles; n++) begin
      color_at[n] = -1;
      depth_at[n] = -1;
      hint_at[n] = -1;
    end
    foreach (env.axi.b_log[i]) begin
      bit [39:0] addr = env.axi.b_log[i].addr;
      if (addr >= c.rgba_base && addr < c.rgba_base + 40'(2048 * tiles)) color_at[(addr - c.rgba_base) / 2048] = env.axi.b_log[i].cycle;
      else if (addr >= c.depth_base && addr < c.depth_base + 40'(512 * tiles)) depth_at[(addr - c.depth_base) / 512] = env.axi.b_log[i].cycle;
      else if (addr >= SURFACE_A0 && addr < SURFACE_A0 + 40'(32 * tiles)) hint_at[(addr - SURFACE_A0) / 32] = env.axi.b_log[i].cycle;
    end
    for (int unsigned n = 0; n < tiles; n++)
      if (color_at[n] < 0 || depth_at[n] < 0 || hint_at[n] < 0)
        tb_fail($sformatf("%s: tile %0d has write responses missing (color %0d, depth %0d, hint %0d)", what, n,
                          color_at[n], depth_at[n], hint_at[n]));

    // every poll against the tiles complete at its setup cycle
    foreach (poll_at[p]) begin
      int unsigned complete = 0, pixels_back = 0;
      for (int unsigned n = 0; n < tiles; n++) begin
        bit pixel_done = color_at[n] >= 0 && depth_at[n] >= 0 && color_at[n] <= poll_at[p] && depth_at[n] <= poll_at[p];
        if (pixel_done) pixels_back++;
        if (pixel_done && hint_at[n] >= 0 && hint_at[n] <= poll_at[p]) complete++;
      end
      if (pixels_back > complete) gaps++;
      if (poll_value[p] > complete) begin
        over++;
        if (over <= 4)
          $display("  PERF_TILES %0d read with setup at cycle %0d, %0d tiles have all responses back, %0d their color and depth",
                   poll_value[p], poll_at[p], complete, pixels_back);
      end
      if (p > 0 && poll_value[p] < poll_value[p - 1]) backward++;
    end
    $display("%s: %0d polls, %0d hint responses held, %0d polls with a tile's color and depth back before its hint",
             what, poll_at.size(), held, gaps);
    setup_check(held == tiles, $sformatf("%0d of %0d hint responses held", held, tiles));
    setup_check(gaps > 0, "no poll fell between a tile's depth and hint responses");
    if (over != 0)
      tb_fail($sformatf("%s: %0d of %0d polls counted a tile before its hint write response", what, over, poll_at.size()));
    if (backward != 0) tb_fail($sformatf("%s: PERF_TILES went down %0d times in the frame", what, backward));
  endtask

endclass
