typedef struct {
  bit [39:0] addr;
  int        len;
  int        work;
} hint_read_t;

class ftb_hint_tests extends ftb_int8_tests;

  // the case whose scene the block holds, so that sequences of one scene load it once
  case_data scene_case;

  // response latencies in cycles: short, and long for the read or write channel
  localparam int unsigned LONG_LAT_MIN = 250;
  localparam int unsigned LONG_LAT_MAX = 300;

  // measured rates may trail the frame without hints by one poll interval's rays
  localparam real RATE_SLACK = 0.01;

  // figures sampled during the last frame
  real         ray_rate;
  real         window_lowest;
  real         window_highest;
  int unsigned full_windows;

  function new(ftb_env env);
    super.new(env);
  endfunction

  virtual function bit owns(string name);
    return name inside {"hint_fixed", "hint_fixed_floor", "hint_fixed_medium", "hint_pose", "hint_pose_30",
                        "hint_pose_100", "hint_pole", "hint_fov_to_full", "hint_full_to_fov", "hint_empty",
                        "hint_empty_full", "hint_miss", "hint_content", "hint_edges", "hint_edges_size"};
  endfunction

  virtual function longint unsigned watchdog(string name);
    if (name inside {"hint_fixed", "hint_fixed_floor", "hint_fixed_medium", "hint_pose", "hint_pose_30",
                     "hint_pose_100", "hint_content"})
      return 64'd20_000_000;
    return 64'd8_000_000;
  endfunction

  task automatic run_hint(string name);
    bit known;
    env.test_name = name;
    $display("test %s", name);
    env.reset_block(8);
    env.wait_reset_done();
    hint_dispatch(name, known);
    if (!known) tb_fail($sformatf("unknown test %s", name));
    env.cycles(10);
    env.finish();
  endtask

  virtual task hint_dispatch(string name, output bit known);
    known = 1;
    case (name)
      "hint_fixed":        test_hint_fixed("hint_fixed");
      "hint_fixed_floor":  test_hint_fixed("hint_fixed_floor");
      "hint_fixed_medium": test_hint_fixed("hint_fixed_medium");
      "hint_pose":         test_hint_pose();
      "hint_pose_30":      test_hint_pose();
      "hint_pose_100":     test_hint_pose();
      "hint_pole":         test_hint_pole(1);
      "hint_fov_to_full":  test_hint_pole(0);
      "hint_full_to_fov":  test_hint_pole(0);
      "hint_miss":         test_hint_rate("miss");
      "hint_empty":        test_hint_rate("empty");
      "hint_empty_full":   test_hint_rate("empty");
      "hint_content":      test_hint_content();
      "hint_edges":        test_hint_edges(0);
      "hint_edges_size":   test_hint_edges(1);
      default:             known = 0;
    endcase
  endtask

  // cases

  // frame 0 from the plusarg's folder, later frames from its frame<k> folders
  function automatic bit get_sequence(string plusarg, ref case_data frames[$]);
    case_data first = get_case(plusarg);
    frames.delete();
    if (first == null) return 0;
    frames.push_back(first);
    for (int k = 1; k < int'(first.frames); k++) begin
      case_data c = new();
      if (!c.load($sformatf("%s/frame%0d", first.dir, k), frames[k - 1])) return 0;
      frames.push_back(c);
    end
    return 1;
  endfunction

  // every plusarg of the list that is given, at least the first
  function automatic bit get_sequences(string plusargs[$], ref case_data views[$][$], ref string names[$]);
    views.delete();
    names.delete();
    foreach (plusargs[i]) begin
      string dir;
      case_data frames[$];
      if (i > 0 && !$value$plusargs({plusargs[i], "=%s"}, dir)) continue;
      if (!get_sequence(plusargs[i], frames)) return 0;
      views.push_back(frames);
      names.push_back(plusargs[i]);
    end
    return 1;
  endfunction

  function automatic bit same_scene(case_data a, case_data b);
    if (a == null || b == null || a.scene_base != b.scene_base || a.scene.size() != b.scene.size()) return 0;
    foreach (a.scene[i]) if (a.scene[i] != b.scene[i]) return 0;
    return 1;
  endfunction

  // Registers of frame 0, and the scene load unless the block already holds the scene. The
  // case's list starts from reset, so a register an earlier view wrote goes back to its reset
  // value first.
  task automatic prepare_view(case_data first);
    if (scene_case != null) restore_frame_regs();
    if (same_scene(scene_case, first)) begin
      env.write_case_regs(first);
    end else begin
      env.prepare(first);
      scene_case = first;
    end
    if (first.prev_hint.size() > 0) env.load_prev_hints(first);
  endtask

  // registers of frame k as they stand after the frames before it
  task automatic write_frame_regs(case_data frames[$], int unsigned k);
    restore_frame_regs();
    for (int unsigned i = 0; i <= k; i++) env.write_case_regs(frames[i]);
  endtask

  task automatic restore_frame_regs();
    reg_spec_t regs[$];
    reg_table(regs);
    foreach (regs[i])
      if (!(regs[i].addr inside {REG_IRQ_ENABLE, REG_SCENE_BASE_LO, REG_SCENE_BASE_HI, REG_DQ_BASE_LO, REG_DQ_BASE_HI}))
        env.apb.write(regs[i].addr, regs[i].reset_value);
  endtask

  // expected traffic

  // the hint read bursts of a frame in walk order, each row of the ring around a work tile
  // split at 4 KiB
  function automatic void expected_hint_reads(case_data c, ref hint_read_t reads[$]);
    fov_map map = frame_map(c);
    int unsigned width = c.tiles_x;
    int unsigned height = c.tiles_y;
    reads.delete();
    if (!c.hint_read) return;
    foreach (map.work[k]) begin
      int unsigned x_lo = (map.work[k].tx > 0) ? map.work[k].tx - 1 : 0;
      int unsigned x_hi = (map.work[k].tx + map.work[k].rate < width) ? map.work[k].tx + map.work[k].rate : width - 1;
      int unsigned y_lo = (map.work[k].ty > 0) ? map.work[k].ty - 1 : 0;
      int unsigned y_hi = (map.work[k].ty + map.work[k].rate < height) ? map.work[k].ty + map.work[k].rate : height - 1;
      for (int unsigned row = y_lo; row <= y_hi; row++) begin
        bit [39:0] addr = c.prev_hint_base + 40'(32 * (width * row + x_lo));
        int unsigned beats = x_hi - x_lo + 1;
        int unsigned room = (4096 - int'(addr[11:0])) / 32;
        if (beats > room) begin
          reads.push_back('{addr, int'(room) - 1, k});
          reads.push_back('{addr + 40'(32 * room), int'(beats - room) - 1, k});
        end else begin
          reads.push_back('{addr, int'(beats) - 1, k});
        end
      end
    end
  endfunction

  // the frame's hint reads since read_log entry first against the walk, burst for burst
  function automatic void check_hint_reads(case_data c, int unsigned first, string what);
    hint_read_t expected[$];
    axi_read_log_t seen[$];
    int unsigned wrong = 0;
    expected_hint_reads(c, expected);
    for (int unsigned i = first; i < env.axi.read_log.size(); i++)
      if (env.axi.read_log[i].id == AXI_ID_HINT) seen.push_back(env.axi.read_log[i]);
    foreach (seen[i]) begin
      if (i >= expected.size()) break;
      if (seen[i].addr != expected[i].addr || seen[i].len != expected[i].len) begin
        wrong++;
        if (wrong <= 4)
          $display("  hint read %0d: %s len %0d, expected %s len %0d for work tile %0d", i, hex40(seen[i].addr),
                   seen[i].len, hex40(expected[i].addr), expected[i].len, expected[i].work);
      end
    end
    if (wrong != 0 || seen.size() != expected.size())
      tb_fail($sformatf("%s: %0d hint read bursts, %0d expected from the walk, %0d differ", what, seen.size(),
                        expected.size(), wrong));
    else if (c.hint_read)
      $display("%s: %0d hint read bursts in walk order", what, seen.size());
  endfunction

  // each hint burst comes right after the color and depth bursts of its own tile
  function automatic void check_hint_write_order(case_data c, string what);
    int unsigned wrong = 0, bursts = 0;
    if (!c.hint_write) return;
    foreach (env.axi.write_log[i]) begin
      bit [39:0] addr = env.axi.write_log[i].addr;
      int unsigned n;
      if (env.axi.write_log[i].len != 0) continue;
      bursts++;
      n = int'((addr - c.hint_base) >> 5);
      if (i < 2 || env.axi.write_log[i - 1].len != 15 || env.axi.write_log[i - 1].addr != c.depth_base + 40'(512 * n) ||
          env.axi.write_log[i - 2].len != 63 || env.axi.write_log[i - 2].addr != c.rgba_base + 40'(2048 * n)) begin
        wrong++;
        if (wrong <= 4) $display("  hint burst %s of tile %0d not right after that tile's color and depth bursts",
                                 hex40(addr), n);
      end
    end
    if (wrong != 0)
      tb_fail($sformatf("%s: %0d of %0d hint bursts out of order", what, wrong, bursts));
  endfunction

  // frames

  // One frame against the model, with its hint traffic. While it runs, PERF_RAYS is polled for
  // the ray table rate (sample "rays") or the encoder windows are read (sample "enc").
  task automatic render_hinted(case_data c, string what, string sample = "");
    int unsigned reads_before = env.axi.read_log.size();
    ray_rate = 0.0;
    full_windows = 0;
    env.apb.write(REG_IRQ_ENABLE, irq_bit(IRQ_SCENE_DONE) | irq_bit(IRQ_FRAME_DONE));
    env.clear_surfaces(c);
    env.hint_windows(c);
    env.start_frame();
    if (sample == "rays") sample_ray_rate(c, ray_rate);
    if (sample == "enc") env.sample_enc_windows(what, window_lowest, window_highest, full_windows);
    env.wait_frame(c, env.frame_timeout(c), 0, what);
    void'(env.sb.compare(c, what));
    env.report_frame(what);
    env.apb.read_expect(REG_STATUS, 32'hC, '1, {what, ": STATUS after the frame"});
    env.apb.read_expect(REG_HINT_STATUS, 32'h0, '1, {what, ": HINT_STATUS after the frame"});
    check_hint_reads(c, reads_before, what);
    check_hint_write_order(c, what);
    $display("%s: PERF hinted %0d hint_skipped %0d, model %0d and %0d", what, env.perf["hinted"],
             env.perf["hint_skipped"], c.counts["hinted"], c.counts["hint_skipped"]);
  endtask

  // Frames of one view in order. A frame at the view of frame 0 skips only grid points of zero
  // alpha when the frame before it was such a frame too, or traced every region coarser than this
  // frame traces any, so it must then equal frame 0 bit for bit. Returns the frames so compared
  // and those among them that followed a coarser frame.
  task automatic render_view(case_data frames[$], string what, output int unsigned equal, output int unsigned after_coarser);
    bit [255:0] color[], depth[];
    bit exact = 0;
    equal = 0;
    after_coarser = 0;
    prepare_view(frames[0]);
    foreach (frames[k]) begin
      string name = $sformatf("%s, frame %0d", what, k);
      if (k > 0) env.write_case_regs(frames[k]);
      render_hinted(frames[k], name);
      if (k == 0) begin
        env.sb.snapshot(frames[0], color, depth);
        exact = !frames[0].hint_read;
      end else begin
        bit coarser = finest_rate(frames[k - 1]) > coarsest_rate(frames[k]);
        bit follows = exact;
        exact = same_view(frames[k], frames[0]) && (follows || coarser);
        if (exact) begin
          equal++;
          if (!follows) after_coarser++;
          if (env.sb.same_as(frames[k], color, depth, {name, ", against frame 0"}))
            $display("%s: equal to frame 0%s", name, follows ? "" : ", after a coarser frame");
        end
      end
    end
  endtask

  // every register that shapes the image, the hint registers and MARGIN left out
  function automatic bit same_view(case_data a, case_data b);
    bit [11:0] addrs[$];
    for (case_data c = a; c != null; c = c.prior) foreach (c.reg_addr[i]) addrs.push_back(c.reg_addr[i]);
    for (case_data c = b; c != null; c = c.prior) foreach (c.reg_addr[i]) addrs.push_back(c.reg_addr[i]);
    foreach (addrs[i]) begin
      if (addrs[i] inside {REG_HINT_CTRL, REG_MARGIN, REG_HINT_BASE_LO, REG_HINT_BASE_HI, REG_PREV_HINT_BASE_LO,
                           REG_PREV_HINT_BASE_HI})
        continue;
      if (a.reg_value(addrs[i], 0) != b.reg_value(addrs[i], 0)) return 0;
    end
    return 1;
  endfunction

  function automatic fov_map frame_map(case_data c);
    fov_map map = new();
    map.set(c.reg_value(REG_IMG_TILES, 32'h0101), c.reg_value(REG_FOV_CTRL, 0), c.reg_value(REG_FOV_GAZE, 0),
            c.reg_value(REG_FOV_RADII, 0));
    return map;
  endfunction

  function automatic int unsigned finest_rate(case_data c);
    fov_map map = frame_map(c);
    int unsigned rate = 4;
    foreach (map.region_rate[i]) if (map.region_rate[i] < rate) rate = map.region_rate[i];
    return rate;
  endfunction

  function automatic int unsigned coarsest_rate(case_data c);
    fov_map map = frame_map(c);
    int unsigned rate = 1;
    foreach (map.region_rate[i]) if (map.region_rate[i] > rate) rate = map.region_rate[i];
    return rate;
  endfunction

  // the rate of every region alike in both frames
  function automatic bit same_rates(case_data a, case_data b);
    fov_map map_a = frame_map(a);
    fov_map map_b = frame_map(b);
    if (map_a.region_rate.size() != map_b.region_rate.size()) return 0;
    foreach (map_a.region_rate[i]) if (map_a.region_rate[i] != map_b.region_rate[i]) return 0;
    return 1;
  endfunction

  // the case's first frame writes hints without reading them and every later frame reads them
  function automatic void check_view_shape(case_data frames[$], string what);
    setup_check(frames.size() >= 2, $sformatf("%s has %0d frames", what, frames.size()));
    setup_check(frames[0].hint_write && !frames[0].hint_read && frames[0].prev_hint.size() == 0,
                {what, ": frame 0 writes hints and reads none"});
    foreach (frames[k])
      if (k > 0) begin
        setup_check(frames[k].hint_read && frames[k].hint_write, $sformatf("%s: frame %0d reads and writes hints", what, k));
        setup_check(frames[k].prev_hint_base == frames[k - 1].hint_base,
                    $sformatf("%s: frame %0d reads the surface frame %0d wrote", what, k, k - 1));
      end
  endfunction

  function automatic bit same_pose(case_data a, case_data b);
    for (int i = 0; i < 12; i++)
      if (a.reg_value(REG_POSE_BASE + 12'(4 * i), 0) != b.reg_value(REG_POSE_BASE + 12'(4 * i), 0)) return 0;
    return 1;
  endfunction

  // tests

  // Views at one pose: every frame after the first reads the hints of the one before and must
  // equal the first, besides the model. A frame with MARGIN 0xFFFFFF starts every ray at t_near.
  task automatic test_hint_fixed(string what);
    case_data views[$][$];
    string names[$];
    int unsigned longest = 0, margin_frames = 0;
    if (!get_sequences('{"CASE", "CASE_B", "CASE_C", "CASE_D"}, views, names)) return;
    foreach (views[v]) begin
      check_view_shape(views[v], names[v]);
      if (views[v].size() > longest) longest = views[v].size();
      foreach (views[v][k]) begin
        case_data c = views[v][k];
        setup_check(same_view(c, views[v][0]), $sformatf("%s: frame %0d at the view of frame 0", names[v], k));
        if (k > 0 && c.reg_value(REG_MARGIN, 32'h8000) == 32'hFF_FFFF) begin
          margin_frames++;
          setup_check(c.counts["hinted"] == 0, $sformatf("%s: model hints no ray of frame %0d", names[v], k));
        end else if (k > 0) begin
          setup_check(c.counts["hinted"] > 0, $sformatf("%s: model hints rays of frame %0d", names[v], k));
        end
      end
    end
    setup_check(longest >= 10, $sformatf("%s: longest view of %0d frames, ten or more", what, longest));
    if (what == "hint_fixed") setup_check(margin_frames > 0, {what, ": a frame with MARGIN 0xFFFFFF"});
    if (what == "hint_fixed_floor")
      setup_check(views[0][0].reg_value(REG_ALPHA_FLOOR, 0) != 0, {what, ": ALPHA_FLOOR set"});

    foreach (views[v]) begin
      int unsigned equal, after_coarser;
      render_view(views[v], $sformatf("%s (%s)", names[v], views[v][0].dir), equal, after_coarser);
      if (equal != views[v].size() - 1)
        tb_fail($sformatf("%s: %0d of %0d frames compared with frame 0", names[v], equal, views[v].size() - 1));
    end
  endtask

  // pose sequences, each of its own plusarg
  task automatic test_hint_pose();
    case_data views[$][$];
    string names[$];
    if (!get_sequences('{"CASE", "CASE_B", "CASE_C", "CASE_D"}, views, names)) return;
    foreach (views[v]) begin
      int unsigned moved = 0;
      check_view_shape(views[v], names[v]);
      foreach (views[v][k]) if (k > 0 && !same_pose(views[v][k], views[v][k - 1])) moved++;
      setup_check(moved == views[v].size() - 1, {names[v], ": the pose changes every frame"});
      foreach (views[v][k])
        if (k > 0) setup_check(views[v][k].counts["hinted"] > 0, $sformatf("%s: model hints rays of frame %0d", names[v], k));
    end
    foreach (views[v]) begin
      int unsigned equal, after_coarser;
      render_view(views[v], $sformatf("%s (%s)", names[v], views[v][0].dir), equal, after_coarser);
    end
  endtask

  // Gaze steps and rate changes between the frame that writes and the one that reads. The frame
  // after a step from rate 4 everywhere back to the gaze of frame 0 must equal frame 0, which
  // holds the thin pole that no rate-4 ray hits.
  task automatic test_hint_pole(bit step);
    case_data views[$][$];
    string names[$];
    int unsigned steps = 0, switches = 0;
    if (!get_sequences('{"CASE", "CASE_B", "CASE_C", "CASE_D"}, views, names)) return;
    foreach (views[v]) begin
      check_view_shape(views[v], names[v]);
      foreach (views[v][k])
        if (k > 0 && same_rates(views[v][k], views[v][k - 1]) == 0) switches++;
    end
    setup_check(switches > 0, "a view changes its rates between frames");
    foreach (views[v]) begin
      int unsigned equal, after_coarser;
      render_view(views[v], $sformatf("%s (%s)", names[v], views[v][0].dir), equal, after_coarser);
      steps += after_coarser;
    end
    if (step) setup_check(steps > 0, "a frame reads hints of a frame traced coarser everywhere");
  endtask

  // Images and registers at the edges of the hint rules, one view each. The views together must
  // take every edge the test is about.
  task automatic test_hint_edges(bit sizes);
    case_data views[$][$];
    string names[$];
    bit one_tile = 0, one_wide = 0, one_high = 0, dilate0 = 0, dilate4 = 0, dt0 = 0, dt_max = 0, preload = 0, first = 0;
    if (!get_sequences('{"CASE", "CASE_B", "CASE_C", "CASE_D", "CASE_E", "CASE_F", "CASE_G", "CASE_H"}, views, names))
      return;
    foreach (views[v])
      foreach (views[v][k]) begin
        case_data c = views[v][k];
        bit hinted = c.hint_read && c.counts["hinted"] > 0;
        if (!c.hint_read) continue;
        if (c.tiles() == 1) one_tile = 1;
        if (c.tiles_x == 1 && c.tiles_y > 1) one_wide = 1;
        if (c.tiles_y == 1 && c.tiles_x > 1) one_high = 1;
        if (c.reg_value(REG_HINT_CTRL, 32'h10)[6:4] == 0 && c.tiles() > 1) dilate0 = 1;
        if (c.reg_value(REG_HINT_CTRL, 32'h10)[6:4] >= 4 && c.tiles() > 1) dilate4 = 1;
        if (c.reg_value(REG_DT, 32'h800) == 0 && hinted) dt0 = 1;
        if (c.reg_value(REG_DT, 32'h800) == 32'hFF_FFFF) dt_max = 1;
        if (c.prev_hint.size() > 0) preload = 1;
        if (hinted && c.counts["terminated"] > 0 && c.counts["terminated"] == c.counts["composited"]) first = 1;
      end
    if (sizes) begin
      setup_check(one_tile && one_wide && one_high, "a hinted image of one tile, one tile wide and one tile high");
    end else begin
      setup_check(dilate0 && dilate4, "hinted frames at DILATE 0 and 4");
      setup_check(dt0 && dt_max, "hinted frames at DT 0 with hinted rays and at DT 0xFFFFFF");
      setup_check(preload, "a frame reading a surface of the case's own");
      setup_check(first, "hinted rays ending at their first sample");
    end
    foreach (views[v]) begin
      int unsigned equal, after_coarser;
      render_view(views[v], $sformatf("%s (%s)", names[v], views[v][0].dir), equal, after_coarser);
    end
  endtask

  // The content frame, then the same frame reading its hints, with their figures side by side.
  task automatic test_hint_content();
    case_data frames[$];
    bit [255:0] color[], depth[];
    bit [31:0] counters[2][string];
    real fraction[2], lowest[2], highest[2];
    int unsigned windows[2];
    string rows[7] = '{"cycles", "rays", "emitted", "composited", "hinted", "hint_skipped", "enc_issue"};
    if (!get_sequence("CASE", frames)) return;
    check_view_shape(frames, "hint_content");
    setup_check(frames.size() == 2 && same_view(frames[1], frames[0]), "hint_content: two frames at one view");
    setup_check(frames[1].counts["hinted"] > 0, "hint_content: model hints rays of frame 1");

    prepare_view(frames[0]);
    foreach (frames[k]) begin
      string name = $sformatf("hint_content, frame %0d", k);
      if (k > 0) env.write_case_regs(frames[k]);
      render_hinted(frames[k], name, "enc");
      env.read_cause_perf();
      env.report_cause_perf(name);
      env.check_cause_perf(name);
      counters[k] = env.perf;
      fraction[k] = env.ratio(env.perf["enc_issue"], env.perf["enc_window"]);
      lowest[k] = window_lowest;
      highest[k] = window_highest;
      windows[k] = full_windows;
      if (k == 0) env.sb.snapshot(frames[0], color, depth);
      else if (env.sb.same_as(frames[1], color, depth, {name, ", against frame 0"})) $display("%s: equal to frame 0", name);
    end

    $display("hint_content: %-30s %12s %12s", "figure", "frame 0", "frame 1");
    foreach (rows[i])
      $display("hint_content: %-30s %12d %12d", {"PERF_", rows[i].toupper()}, counters[0][rows[i]], counters[1][rows[i]]);
    $display("hint_content: %-30s %12.3f %12.3f", "samples emitted a ray", env.ratio(counters[0]["emitted"], counters[0]["rays"]),
             env.ratio(counters[1]["emitted"], counters[1]["rays"]));
    $display("hint_content: %-30s %12.3f %12.3f", "samples composited a ray",
             env.ratio(counters[0]["composited"], counters[0]["rays"]), env.ratio(counters[1]["composited"], counters[1]["rays"]));
    $display("hint_content: %-30s %12.3f %12.3f", "encoder issue fraction", fraction[0], fraction[1]);
    $display("hint_content: %-30s %12.3f %12.3f", "lowest full window", lowest[0], lowest[1]);
    $display("hint_content: %-30s %12.3f %12.3f", "highest full window", highest[0], highest[1]);
    $display("hint_content: %-30s %12d %12d", "full windows", windows[0], windows[1]);
    for (int k = 0; k < 2; k++) begin
      string prefix = $sformatf("hint_content_frame%0d", k);
      env.metric({prefix, "_frame_cycles"}, real'(counters[k]["cycles"]));
      env.metric({prefix, "_emitted_per_ray"}, env.ratio(counters[k]["emitted"], counters[k]["rays"]));
      env.metric({prefix, "_composited_per_ray"}, env.ratio(counters[k]["composited"], counters[k]["rays"]));
      env.metric({prefix, "_hinted"}, real'(counters[k]["hinted"]));
      env.metric({prefix, "_hint_skipped"}, real'(counters[k]["hint_skipped"]));
      env.metric({prefix, "_enc_issue_fraction"}, fraction[k]);
      env.metric({prefix, "_enc_window_lowest"}, lowest[k]);
      env.metric({prefix, "_enc_window_highest"}, highest[k]);
    end
  endtask

  // The ray table rate of the hinted frame against the same frame without hints, at short
  // latencies and at a long read latency. With a long write latency the third burst of every
  // tile lowers the write bound, so there the rates are printed only.
  task automatic test_hint_rate(string kind);
    case_data plain, frames[$];
    real plain_rate[3], hint_rate[3], plain_frame[3], hint_frame[3], plain_bound[3], hint_bound[3];
    string settings[3] = '{"short", "long_read", "long"};
    if (!get_sequence("CASE", frames)) return;
    setup_check(frames.size() == 2, {kind, ": two frames, the second reading the hints of the first"});
    if ($test$plusargs("CASE_PLAIN=")) begin
      plain = get_case("CASE_PLAIN");
      if (plain == null) return;
    end else begin
      // frame 0 reads no hints, so without writing them its image and counts stay the model's
      plain = new frames[0];
      plain.hint_write = 0;
    end
    check_view_shape(frames, kind);
    setup_check(same_scene(plain, frames[0]) && plain.tiles() == frames[0].tiles(),
                {kind, ": the frame without hints has the scene and size of the hinted one"});
    setup_check(plain.counts["hits"] == 0, {kind, ": no ray hits the box"});

    env.axi.set_timing("quick");
    prepare_view(frames[0]);
    foreach (settings[s]) begin
      string name;
      if (settings[s] == "long_read") env.axi.set_latency(LONG_LAT_MIN, LONG_LAT_MAX, 1, 4);
      if (settings[s] == "long") env.axi.set_latency(LONG_LAT_MIN, LONG_LAT_MAX, LONG_LAT_MIN, LONG_LAT_MAX);

      // without hints
      restore_frame_regs();
      env.write_case_regs(plain);
      env.apb.write(REG_HINT_CTRL, 32'h10);
      name = $sformatf("%s frame without hints, %s latency", kind, settings[s]);
      render_hinted(plain, name, "rays");
      plain_rate[s] = ray_rate;
      plain_frame[s] = env.ratio(env.perf["rays"], env.perf["cycles"]);
      plain_bound[s] = env.write_bound_rate();

      // hints written, then read and written
      write_frame_regs(frames, 0);
      if (s == 0) render_hinted(frames[0], $sformatf("%s frame writing hints, %s latency", kind, settings[s]));
      write_frame_regs(frames, frames.size() - 1);
      name = $sformatf("%s frame reading hints, %s latency", kind, settings[s]);
      render_hinted(frames[frames.size() - 1], name, "rays");
      hint_rate[s] = ray_rate;
      hint_frame[s] = env.ratio(env.perf["rays"], env.perf["cycles"]);
      hint_bound[s] = env.write_bound_rate(RGBA_TILE_BEATS + DEPTH_TILE_BEATS + 1);

      $display("%s, %s latency: rays a cycle without and with hints, ray table %0.3f and %0.3f, frame %0.3f and %0.3f, write bound %0.3f and %0.3f",
               kind, settings[s], plain_rate[s], hint_rate[s], plain_frame[s], hint_frame[s], plain_bound[s],
               hint_bound[s]);
      env.metric($sformatf("%s_%s_plain_ray_table_rays_per_cycle", kind, settings[s]), plain_rate[s]);
      env.metric($sformatf("%s_%s_hint_ray_table_rays_per_cycle", kind, settings[s]), hint_rate[s]);
      env.metric($sformatf("%s_%s_plain_frame_rays_per_cycle", kind, settings[s]), plain_frame[s]);
      env.metric($sformatf("%s_%s_hint_frame_rays_per_cycle", kind, settings[s]), hint_frame[s]);
      env.metric($sformatf("%s_%s_plain_write_bound_rays_per_cycle", kind, settings[s]), plain_bound[s]);
      env.metric($sformatf("%s_%s_hint_write_bound_rays_per_cycle", kind, settings[s]), hint_bound[s]);
      if (settings[s] != "long" && kind == "miss" && hint_rate[s] < plain_rate[s] - RATE_SLACK)
        tb_fail($sformatf("%s: ray table takes %0.3f rays a cycle with hints, %0.3f without", name, hint_rate[s],
                          plain_rate[s]));
      if (settings[s] != "long" && kind == "empty" && (plain_bound[s] <= 0.0 || hint_bound[s] <= 0.0))
        tb_fail($sformatf("%s: write bound %0.3f without hints and %0.3f with them, the rate check needs both above zero",
                          name, plain_bound[s], hint_bound[s]));
      else if (settings[s] != "long" && kind == "empty" &&
               hint_frame[s] / hint_bound[s] < plain_frame[s] / plain_bound[s] - RATE_SLACK)
        tb_fail($sformatf("%s: %0.3f rays a cycle over the frame at a write bound of %0.3f, without hints %0.3f at %0.3f",
                          name, hint_frame[s], hint_bound[s], plain_frame[s], plain_bound[s]));
    end
  endtask

endclass
