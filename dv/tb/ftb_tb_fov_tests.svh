typedef struct {
  int unsigned tx;
  int unsigned ty;
  int unsigned rate;
  int unsigned region;
} work_tile_t;

// region rates, work tiles and inside rays of a frame, worked out from the register values
class fov_map;

  int unsigned width;
  int unsigned height;
  bit          enable;
  longint      gaze_x;
  longint      gaze_y;
  longint      radius1;
  longint      radius2;
  int unsigned region_rate[$];
  longint      region_d2[$];
  work_tile_t  work[$];

  function automatic void set(bit [31:0] tiles, bit [31:0] ctrl, bit [31:0] gaze, bit [31:0] radii);
    width   = tiles[7:0];
    height  = tiles[15:8];
    enable  = ctrl[0];
    gaze_x  = longint'($signed(gaze[15:0]));
    gaze_y  = longint'($signed(gaze[31:16]));
    radius1 = longint'(radii[15:0]);
    radius2 = longint'(radii[31:16]);
    build();
  endfunction

  function automatic void from_case(case_data c);
    set(c.reg_value(REG_IMG_TILES, 32'h0101), c.reg_value(REG_FOV_CTRL, 0), c.reg_value(REG_FOV_GAZE, 0),
        c.reg_value(REG_FOV_RADII, 0));
  endfunction

  function automatic int unsigned regions_x();
    return (width + 3) / 4;
  endfunction

  function automatic int unsigned regions_y();
    return (height + 3) / 4;
  endfunction

  function automatic longint clamp(longint value, longint lo, longint hi);
    if (value < lo) return lo;
    if (value > hi) return hi;
    return value;
  endfunction

  // squared distance from the gaze to the nearest point of the whole 64x64 region
  function automatic longint distance2(int unsigned rx, int unsigned ry);
    longint x0 = 64 * longint'(rx);
    longint y0 = 64 * longint'(ry);
    longint dx = gaze_x - clamp(gaze_x, x0, x0 + 63);
    longint dy = gaze_y - clamp(gaze_y, y0, y0 + 63);
    return dx * dx + dy * dy;
  endfunction

  function automatic int unsigned rate_of(longint d2);
    if (!enable || d2 <= radius1 * radius1) return 1;
    if (d2 <= radius2 * radius2) return 2;
    return 4;
  endfunction

  function automatic void build();
    region_rate.delete();
    region_d2.delete();
    work.delete();
    for (int unsigned ry = 0; ry < regions_y(); ry++)
      for (int unsigned rx = 0; rx < regions_x(); rx++) begin
        longint d2 = distance2(rx, ry);
        int unsigned r = rate_of(d2);
        region_rate.push_back(r);
        region_d2.push_back(d2);
        for (int unsigned j = 0; j < 4 / r; j++)
          for (int unsigned i = 0; i < 4 / r; i++) begin
            work_tile_t w;
            w.tx = 4 * rx + r * i;
            w.ty = 4 * ry + r * j;
            w.rate = r;
            w.region = ry * regions_x() + rx;
            if (w.tx < width && w.ty < height) work.push_back(w);
          end
      end
  endfunction

  function automatic bit block_inside(work_tile_t w, int unsigned bx, int unsigned by);
    return 16 * w.tx + w.rate * bx < 16 * width && 16 * w.ty + w.rate * by < 16 * height;
  endfunction

  function automatic longint unsigned inside_rays();
    longint unsigned rays = 0;
    foreach (work[k])
      for (int unsigned by = 0; by < 16; by++)
        for (int unsigned bx = 0; bx < 16; bx++)
          if (block_inside(work[k], bx, by)) rays++;
    return rays;
  endfunction

  function automatic int unsigned regions_at(int unsigned rate);
    int unsigned count = 0;
    foreach (region_rate[i]) if (region_rate[i] == rate) count++;
    return count;
  endfunction

  function automatic int unsigned work_tiles_at(int unsigned rate);
    int unsigned count = 0;
    foreach (work[k]) if (work[k].rate == rate) count++;
    return count;
  endfunction

  // the image edge cuts the region
  function automatic bit partial(int unsigned region);
    int unsigned rx = region % regions_x();
    int unsigned ry = region / regions_x();
    return 4 * rx + 4 > width || 4 * ry + 4 > height;
  endfunction

  function automatic int unsigned partial_regions_at(int unsigned rate);
    int unsigned count = 0;
    foreach (region_rate[i]) if (region_rate[i] == rate && partial(i)) count++;
    return count;
  endfunction

  function automatic bit has_distance(longint d2);
    foreach (region_d2[i]) if (region_d2[i] == d2) return 1;
    return 0;
  endfunction

  function automatic bit rate_at_or_beyond(int unsigned rate, longint d2);
    foreach (region_rate[i]) if (region_rate[i] == rate && region_d2[i] >= d2) return 1;
    return 0;
  endfunction

  function automatic bit gaze_in_image();
    return gaze_x >= 0 && gaze_y >= 0 && gaze_x < 16 * longint'(width) && gaze_y < 16 * longint'(height);
  endfunction

  function automatic string summary();
    return $sformatf("%0dx%0d tiles, foveation %s, gaze (%0d, %0d), R1 %0d, R2 %0d, regions at rate 1/2/4 %0d/%0d/%0d, work tiles %0d/%0d/%0d, %0d inside rays",
                     width, height, enable ? "on" : "off", gaze_x, gaze_y, radius1, radius2, regions_at(1),
                     regions_at(2), regions_at(4), work_tiles_at(1), work_tiles_at(2), work_tiles_at(4),
                     inside_rays());
  endfunction

endclass

class ftb_fov_tests extends ftb_queue_tests;

  // accept cycle timing of the race tests
  longint counter_offset;
  longint start_latency;

  function new(ftb_env env);
    super.new(env);
  endfunction

  task automatic dispatch(string name, output bit known);
    known = 1;
    case (name)
      "frame_fov_content":   test_frame_fov_content();
      "fov_r1all":           test_fov_r1all();
      "fov_cases":           test_fov_cases();
      "fov_odd":             test_fov_odd();
      "frame_fov_empty_720": test_frame_fov_empty_720();
      "queue_fov_toggle":    test_queue_fov_toggle();
      "queue_late_gaze":     test_queue_late_gaze();
      "queue_format_race":   test_queue_format_race();
      "reset_fov_drain":     test_reset_fov_drain();
      "err_axi_write_fov":   test_err_axi_write_fov();
      "start_after_load":    test_start_after_load();
      default:               super.dispatch(name, known);
    endcase
  endtask

  // frame checks

  function automatic fov_map map_of(case_data c);
    fov_map map = new();
    map.from_case(c);
    $display("case %s: %s", c.dir, map.summary());
    return map;
  endfunction

  function automatic void setup_check(bit ok, string what);
    if (!ok) tb_fail({"test setup: ", what});
  endfunction

  task automatic write_fov_regs(case_data c);
    env.apb.write(REG_FOV_CTRL, c.reg_value(REG_FOV_CTRL, 0));
    env.apb.write(REG_FOV_GAZE, c.reg_value(REG_FOV_GAZE, 0));
    env.apb.write(REG_FOV_RADII, c.reg_value(REG_FOV_RADII, 0));
  endtask

  // Within a work tile the output tiles go out in raster order, each as its color burst and then
  // its depth burst, so the first AW of each surface block must follow that order.
  function automatic void check_tile_order(fov_map map, bit [39:0] rgba_base, bit [39:0] depth_base, string what);
    int aw_index[bit [39:0]];
    int unsigned faults = 0;
    foreach (env.axi.write_log[i])
      if (!aw_index.exists(env.axi.write_log[i].addr)) aw_index[env.axi.write_log[i].addr] = i;
    foreach (map.work[k]) begin
      int last = -1;
      for (int unsigned j = 0; j < map.work[k].rate; j++)
        for (int unsigned i = 0; i < map.work[k].rate; i++) begin
          int unsigned tx = map.work[k].tx + i;
          int unsigned ty = map.work[k].ty + j;
          int unsigned n = map.width * ty + tx;
          bit [39:0] color = rgba_base + 40'(2048 * n);
          bit [39:0] depth = depth_base + 40'(512 * n);
          if (tx >= map.width || ty >= map.height) continue;
          if (!aw_index.exists(color) || !aw_index.exists(depth)) continue;
          if (aw_index[color] < last || aw_index[depth] < aw_index[color]) begin
            faults++;
            if (faults <= 4)
              $display("  output tile (%0d,%0d) of the rate %0d work tile at (%0d,%0d): color burst %0d, depth burst %0d, previous tile's depth burst %0d",
                       tx, ty, map.work[k].rate, map.work[k].tx, map.work[k].ty, aw_index[color], aw_index[depth], last);
          end
          last = aw_index[depth];
        end
    end
    if (faults != 0) tb_fail($sformatf("%s: %0d output tiles out of raster order in their work tile", what, faults));
  endfunction

  // PERF_TILES, the inside rays and the write order, after wait_frame and the surface compare
  task automatic check_fov_frame(case_data c, fov_map map, string what, bit [39:0] rgba_base = 0,
                                 bit [39:0] depth_base = 0);
    bit [31:0] tiles, rays;
    longint unsigned inside_rays = map.inside_rays();
    int unsigned image_tiles = map.width * map.height;
    if (rgba_base == 0) rgba_base = c.rgba_base;
    if (depth_base == 0) depth_base = c.depth_base;
    env.apb.read(REG_PERF_TILES, tiles);
    env.apb.read(REG_PERF_RAYS, rays);
    if (tiles != 32'(image_tiles))
      tb_fail($sformatf("%s: PERF_TILES %0d, the image has %0d output tiles", what, tiles, image_tiles));
    if (!c.counts.exists("tiles")) tb_fail($sformatf("%s: counts.txt has no tiles", what));
    else if (c.counts["tiles"] != image_tiles)
      tb_fail($sformatf("%s: the model counts %0d tiles for %0d output tiles", what, c.counts["tiles"], image_tiles));
    if (c.counts["rays"] != inside_rays)
      tb_fail($sformatf("%s: the model counts %0d rays, the walk of its registers has %0d inside rays", what,
                        c.counts["rays"], inside_rays));
    if (rays != 32'(inside_rays))
      tb_fail($sformatf("%s: PERF_RAYS %0d, %0d inside rays", what, rays, inside_rays));
    check_tile_order(map, rgba_base, depth_base, what);
    $display("%s: PERF_TILES %0d, PERF_RAYS %0d, %s", what, tiles, rays, map.summary());
  endtask

  task automatic render_fov(case_data c, fov_map map, string what, bit [31:0] extra_irq = 0);
    env.guard_surfaces(c);
    env.render(c, what, 0, extra_irq);
    check_fov_frame(c, map, what);
  endtask

  // frame_fov_content

  task automatic test_frame_fov_content();
    case_data c = get_case("CASE");
    fov_map map;
    if (c == null) return;
    map = map_of(c);
    setup_check(map.enable && map.regions_at(1) > 0 && map.regions_at(2) > 0 && map.regions_at(4) > 0,
                "the foveated content frame does not use all three rates");
    env.prepare(c);
    env.guard_surfaces(c);
    render_counted(c, "fov_content frame", "fov_content");
    check_fov_frame(c, map, "fov_content frame");
    content_metrics("fov_content");
    env.metric("fov_content_rays", real'(env.perf["rays"]));
    env.metric("fov_content_pixels_per_cycle", env.ratio(32'(map.width * map.height * TILE_PIXELS), env.perf["cycles"]));
  endtask

  // fov_r1all

  // R1 over the whole image renders the frame of foveation off, bit for bit
  task automatic test_fov_r1all();
    case_data all = get_case("CASE");
    case_data off = get_case("CASE_B");
    fov_map all_map, off_map;
    bit [255:0] color[], depth[];
    if (all == null || off == null) return;
    same_scene(all, off);
    all_map = map_of(all);
    setup_check(all_map.enable && all_map.regions_at(1) == all_map.region_rate.size(),
                "R1 does not put every region at rate 1");
    setup_check(all.tiles_x == off.tiles_x && all.tiles_y == off.tiles_y, "the two cases differ in size");
    env.prepare(all);
    render_fov(all, all_map, "frame with R1 over the image");
    env.sb.snapshot(all, color, depth);
    pipeline_metrics("fov_r1all");

    // the same registers with foveation off
    env.write_case_regs(off);
    env.apb.write(REG_FOV_CTRL, 0);
    off_map = new();
    off_map.set(off.reg_value(REG_IMG_TILES, 32'h0101), 0, all.reg_value(REG_FOV_GAZE, 0),
                all.reg_value(REG_FOV_RADII, 0));
    render_fov(off, off_map, "frame with foveation off");
    void'(env.sb.same_as(off, color, depth, "frame with foveation off against R1 over the image"));
    pipeline_metrics("fov_off");
  endtask

  // fov_cases

  // what each case of the cheap scene must exercise, from its registers
  function automatic void check_role(string role, fov_map m, string dir);
    string what = $sformatf("%s (%s)", dir, role);
    case (role)
      "CASE_OFF": setup_check(!m.enable, {what, " has foveation on"});
      "CASE_CORNER": begin
        longint right = 16 * longint'(m.width) - 1;
        longint bottom = 16 * longint'(m.height) - 1;
        setup_check(m.enable && (m.gaze_x == 0 || m.gaze_x == right) && (m.gaze_y == 0 || m.gaze_y == bottom),
                    {what, " has its gaze off the image corners"});
        setup_check(m.regions_at(1) > 0 && m.regions_at(1) < m.region_rate.size(), {what, " has a single rate"});
      end
      "CASE_FAR":
        setup_check(m.enable && !m.gaze_in_image() && m.regions_at(4) == m.region_rate.size(),
                    {what, " does not put every region at rate 4 from outside the image"});
      "CASE_ZERO":
        setup_check(m.enable && m.radius1 == 0 && m.radius2 == 0 && m.regions_at(1) == 1 && m.regions_at(2) == 0,
                    {what, " is not R1 = R2 = 0 with one region at rate 1"});
      "CASE_R2_BELOW":
        setup_check(m.enable && m.radius2 < m.radius1 && m.regions_at(2) == 0 && m.regions_at(1) > 0 &&
                    m.regions_at(4) > 0, {what, " is not R2 below R1 with rates 1 and 4"});
      "CASE_EXACT":
        setup_check(m.enable && m.has_distance(m.radius1 * m.radius1) && m.has_distance(m.radius1 * m.radius1 + 1) &&
                    m.has_distance(m.radius2 * m.radius2) && m.has_distance(m.radius2 * m.radius2 + 1),
                    {what, " has no regions at d2 of exactly R1^2 and R2^2 and one beyond each"});
      "CASE_WIDE":
        setup_check(m.enable && m.rate_at_or_beyond(1, 64'h8000_0000) && m.rate_at_or_beyond(2, 64'h8000_0000),
                    {what, " has no regions at rates 1 and 2 with d2 of 2^31 or more"});
      default: tb_fail($sformatf("test setup: unknown role %s", role));
    endcase
  endfunction

  task automatic test_fov_cases();
    string roles[7] = '{"CASE_OFF", "CASE_CORNER", "CASE_FAR", "CASE_ZERO", "CASE_R2_BELOW", "CASE_EXACT", "CASE_WIDE"};
    case_data cases[7];
    fov_map maps[7];
    foreach (roles[k]) begin
      cases[k] = get_case(roles[k]);
      if (cases[k] == null) return;
      maps[k] = map_of(cases[k]);
      check_role(roles[k], maps[k], cases[k].dir);
      if (k > 0) same_scene(cases[0], cases[k]);
    end
    env.prepare(cases[0]);
    foreach (roles[k]) begin
      env.write_case_regs(cases[k]);
      write_fov_regs(cases[k]);
      render_fov(cases[k], maps[k], $sformatf("%s frame", cases[k].dir));
    end

    // foveation off again after the foveated frames
    env.write_case_regs(cases[0]);
    write_fov_regs(cases[0]);
    render_fov(cases[0], maps[0], $sformatf("%s frame after the foveated ones", cases[0].dir));
  endtask

  // fov_odd

  task automatic test_fov_odd();
    case_data c = get_case("CASE");
    fov_map map;
    longint unsigned blocks;
    if (c == null) return;
    map = map_of(c);
    blocks = 256 * longint'(map.work.size());
    setup_check(map.enable && map.width % 4 != 0 && map.height % 4 != 0, "the image is a multiple of 4 tiles");
    setup_check(map.partial_regions_at(2) > 0 && map.partial_regions_at(4) > 0,
                "no region cut by the image edge at rate 2 and at rate 4");
    setup_check(blocks > map.inside_rays(), "no outside rays");
    $display("odd frame: %0d work tiles, %0d rays of which %0d outside", map.work.size(), blocks,
             blocks - map.inside_rays());
    env.prepare(c);
    render_fov(c, map, "odd-sized foveated frame");
  endtask

  // frame_fov_empty_720

  task automatic test_frame_fov_empty_720();
    case_data c = get_case("CASE");
    fov_map map;
    real pixels;
    if (c == null) return;
    map = map_of(c);
    setup_check(map.enable && map.gaze_in_image(), "the frame is not foveated with the gaze in the image");
    pixels = real'(map.width * map.height * TILE_PIXELS);
    env.axi.set_timing("quick");
    env.prepare(c);
    render_fov(c, map, "1280x720 empty foveated frame");
    if (env.perf["emitted"] != 0 || env.mlp.handshakes != 0)
      tb_fail($sformatf("empty scene emitted %0d samples and sent %0d MLP requests", env.perf["emitted"],
                        env.mlp.handshakes));
    env.metric("fov_empty_720_pixels_per_cycle", env.perf["cycles"] ? pixels / real'(env.perf["cycles"]) : 0.0);
    env.metric("fov_empty_720_rays_per_cycle", env.ratio(env.perf["rays"], env.perf["cycles"]));
    env.metric("fov_empty_720_rays", real'(env.perf["rays"]));
    env.metric("fov_empty_720_frame_cycles", real'(env.perf["cycles"]));
    env.metric("fov_empty_720_write_bound_pixels_per_cycle", env.write_bound_rate());
    // The depth staging keeps the write port the only bound at every rate. The frame's own start and
    // drain cost well under 2% of its 300,000 cycles.
    if (env.perf["cycles"] == 0 || pixels / real'(env.perf["cycles"]) < 0.98 * env.write_bound_rate())
      tb_fail($sformatf("1280x720 empty foveated frame: %0.3f pixels a cycle, below 0.98 of the write bound %0.3f",
                        env.perf["cycles"] ? pixels / real'(env.perf["cycles"]) : 0.0, env.write_bound_rate()));
  endtask

  // queue_fov_toggle

  function automatic void guard_frames(queued_frame f[$]);
    env.axi.guard_off();
    foreach (f[k]) begin
      env.axi.guard_window(f[k].rgba_base, longint'(f[k].c.rgba_beats) * 32);
      env.axi.guard_window(f[k].depth_base, longint'(f[k].c.depth_beats) * 32);
    end
  endfunction

  task automatic run_ring(queued_frame f[$], int unsigned first, bit [31:0] dq_ctrl, string what);
    bit [31:0] tiles;
    int unsigned last = next_entry(first, f.size());
    foreach (f[k]) put(f[k], next_entry(first, k));
    guard_frames(f);
    watch_begin();
    env.apb.write(REG_DQ_CTRL, dq_ctrl);
    env.apb.write(REG_DQ_PROD, last);
    watch(last, irq_bit(IRQ_FRAME_DONE) | irq_bit(IRQ_QUEUE_EMPTY), 0, queue_timeout(0, 0) + f.size() * env.frame_timeout(f[0].c),
          what);
    wait_engine_idle(what);
    settle(500, irq_bit(IRQ_FRAME_DONE) | irq_bit(IRQ_QUEUE_EMPTY), what);
    expect_count(IRQ_FRAME_DONE, f.size(), what);
    expect_count(IRQ_QUEUE_EMPTY, 1, what);
    foreach (f[k]) begin
      fov_map map = new();
      map.from_case(f[k].c);
      void'(check_frame(f[k], what));
      check_tile_order(map, f[k].rgba_base, f[k].depth_base, {what, ", ", frame_label(f[k])});
    end
    check_last_counts(f[f.size() - 1], what);
    env.apb.read(REG_PERF_TILES, tiles);
    if (tiles != 32'(f[f.size() - 1].c.tiles()))
      tb_fail($sformatf("%s: PERF_TILES %0d after the last frame of %0d tiles", what, tiles, f[f.size() - 1].c.tiles()));
    env.apb.write(REG_DQ_CTRL, 0);
  endtask

  task automatic test_queue_fov_toggle();
    case_data off = get_case("CASE_OFF");
    case_data on = get_case("CASE_ON");
    case_data far = get_case("CASE_FAR");
    case_data order[5];
    queued_frame f[$];
    int unsigned first = 5;
    fov_map on_map, far_map;
    if (off == null || on == null || far == null) return;
    same_scene(off, on);
    same_scene(off, far);
    setup_check(!map_of(off).enable, "the foveation-off case has foveation on");
    on_map = map_of(on);
    far_map = map_of(far);
    setup_check(on_map.enable && far_map.enable, "the foveated cases have foveation off");
    prepare_queue(off, first);

    // registers hold a foveation that neither ring format may take
    env.apb.write(REG_FOV_CTRL, 32'h1);
    env.apb.write(REG_FOV_GAZE, $urandom());
    env.apb.write(REG_FOV_RADII, $urandom());

    // foveation on and off in turn, from the descriptor words
    order = '{on, off, far, off, on};
    foreach (order[k]) f.push_back(new_frame(order[k], $sformatf("frame %0d (%s)", k, order[k].dir), 0, 0, k % 2, 1, 0));
    run_ring(f, first, 32'h3, "foveation toggled in a ring with FORMAT set");

    // FORMAT clear: the same words and LATE_GAZE ignored, every frame at full rate
    f.delete();
    foreach (order[k]) begin
      queued_frame g = new_frame(off, $sformatf("frame %0d with the words of %s, FORMAT clear", k, order[k].dir), 0, 0,
                                 k % 2);
      g.words[44] = order[k].reg_value(REG_FOV_CTRL, 0);
      g.words[45] = order[k].reg_value(REG_FOV_GAZE, 0);
      g.words[46] = order[k].reg_value(REG_FOV_RADII, 0);
      g.words[1][DESC_FLAG_LATE_GAZE] = k % 2;
      f.push_back(g);
    end
    run_ring(f, next_entry(first, 5), 32'h1, "foveation words in a ring with FORMAT clear");
    check_no_stray("foveation toggled in the queue");
  endtask

  // queue_late_gaze

  task automatic test_queue_late_gaze();
    late_race("CASE", "CASE_B");
    if ($test$plusargs("CASE_C")) late_race("CASE_C", "CASE_D");
  endtask

  // Accept cycle of the running frame from PERF_CYCLES, once the counters show it started. The
  // value is taken a few cycles later, clear of the start.
  task automatic accept_cycle(bit [31:0] previous, output longint accepted);
    bit [31:0] perf;
    longint deadline = env.now() + 20_000;
    accepted = -1;
    do env.apb.read(REG_PERF_CYCLES, perf);
    while (perf == previous && env.now() < deadline);
    if (perf == previous) begin
      tb_fail("test setup: no frame start seen in PERF_CYCLES");
      return;
    end
    env.cycles(4);
    env.apb.read(REG_PERF_CYCLES, perf);
    accepted = env.apb.setup_cycle - counter_offset - longint'(perf);
  endtask

  // offset of PERF_CYCLES against the accept cycle, on a frame through CTRL accepted in the cycle
  // after its write
  task automatic measure_counter_offset(case_data c);
    bit [31:0] perf;
    void'(reg_frame(c, "frame through CTRL"));
    env.guard_surfaces(c);
    env.clear_surfaces(c);
    env.start_frame();
    env.cycles(8);
    env.apb.read(REG_PERF_CYCLES, perf);
    counter_offset = env.apb.setup_cycle - (env.frame_start_cycle + 1) - longint'(perf);
    env.wait_frame(c, env.frame_timeout(c), 0, "frame through CTRL for the counter offset");
    void'(env.sb.compare(c, "frame through CTRL for the counter offset"));
    $display("PERF_CYCLES reads %0d less than the cycles since the accept cycle", counter_offset);
    env.axi.guard_off();
  endtask

  // the fetch at a fixed pace, so a frame starts a fixed number of cycles after DQ_PROD moves
  function automatic void fixed_fetch_pace(bit on);
    env.axi.ar_pace    = on;
    env.axi.r_pace_gap = on ? 3 : 0;
    if (on) begin
      env.axi.r_valid_pct  = 100;
      env.axi.r_lat_min    = 2;
      env.axi.r_lat_max    = 2;
      env.axi.r_switch_pct = 0;
    end else begin
      env.axi.set_timing("default");
      env.axi.r_switch_pct = 30;
    end
  endfunction

  // cycles from the DQ_PROD write that adds f to the accept cycle of its frame, with the queue enabled
  task automatic measure_start_latency(queued_frame f, ref int unsigned entry);
    bit [31:0] last_perf;
    longint prod_done, accepted;
    put(f, entry);
    env.apb.read(REG_PERF_CYCLES, last_perf);
    env.apb.write(REG_DQ_PROD, next_entry(entry));
    prod_done = env.apb.done_cycle;
    accept_cycle(last_perf, accepted);
    start_latency = accepted - prod_done;
    $display("queued frame accepted %0d cycles after the DQ_PROD write", start_latency);
    finish_late('{f}, next_entry(entry), f.name);
    entry = next_entry(entry);
  endtask

  // Two frames queued by one DQ_PROD write, and a register write completing offset cycles from the
  // first frame's accept cycle. The frames' cases give the outcome each must match.
  task automatic race_pair(queued_frame first, queued_frame second, ref int unsigned entry, input bit [11:0] addr,
                           input bit [31:0] old_value, input bit [31:0] new_value, input int offset,
                           input int unsigned write_wait, input string what);
    bit [31:0] last_perf;
    longint prod_done, accepted, done;
    put(first, entry);
    put(second, next_entry(entry));
    env.apb.write(addr, old_value);
    wait_engine_idle(what);
    env.apb.read(REG_PERF_CYCLES, last_perf);
    env.apb.write(REG_DQ_PROD, next_entry(entry, 2));
    prod_done = env.apb.done_cycle;
    write_at(addr, new_value, prod_done + start_latency + offset, write_wait, done);
    accept_cycle(last_perf, accepted);
    if (done != prod_done + start_latency + offset || accepted != prod_done + start_latency)
      tb_fail($sformatf("%s: test setup missed its timing, write at %0d (planned %0d), accepted at %0d (planned %0d)",
                        what, done, prod_done + start_latency + offset, accepted, prod_done + start_latency));
    finish_late('{first, second}, next_entry(entry, 2), what);
    entry = next_entry(entry, 2);
  endtask

  // A queued frame with LATE_GAZE takes FOV_GAZE and FOV_RADII as they stand in its accept cycle:
  // a write completing in the cycle before is taken, one completing in the accept cycle or after
  // it goes to the next frame.
  task automatic late_race(string old_arg, string new_arg);
    case_data a = get_case(old_arg);
    case_data b = get_case(new_arg);
    int offsets[3] = '{-1, 0, 1};
    int unsigned entry = 0;
    int unsigned race_wait;
    bit [11:0] race_reg;
    bit [31:0] old_value, new_value;
    bit [11:0] addrs[$];
    if (a == null || b == null) return;
    same_scene(a, b);

    // the two cases differ in exactly one of FOV_GAZE and FOV_RADII
    if (a.reg_value(REG_FOV_GAZE, 0) != b.reg_value(REG_FOV_GAZE, 0)) race_reg = REG_FOV_GAZE;
    else race_reg = REG_FOV_RADII;
    old_value = a.reg_value(race_reg, 0);
    new_value = b.reg_value(race_reg, 0);
    foreach (a.reg_addr[i]) addrs.push_back(a.reg_addr[i]);
    foreach (b.reg_addr[i]) addrs.push_back(b.reg_addr[i]);
    addrs.push_back(REG_FOV_CTRL);
    addrs.push_back(REG_FOV_GAZE);
    addrs.push_back(REG_FOV_RADII);
    foreach (addrs[i])
      if (addrs[i] != race_reg && a.reg_value(addrs[i], 0) != b.reg_value(addrs[i], 0))
        tb_fail($sformatf("test setup: cases %s and %s differ at 0x%03h besides 0x%03h", a.dir, b.dir, addrs[i], race_reg));
    setup_check(old_value != new_value && a.reg_value(REG_FOV_CTRL, 0) == 1, "the two cases do not race a foveated frame");
    $display("late %s: 0x%08h (%s) against 0x%08h (%s)", race_reg == REG_FOV_GAZE ? "gaze" : "radii", old_value, a.dir,
             new_value, b.dir);

    frames.delete();
    env.axi.clear_write_log();
    prepare_queue(a, entry);
    write_fov_regs(a);
    write_timing(race_reg, old_value, race_wait);
    measure_counter_offset(a);
    fixed_fetch_pace(1);
    env.apb.write(REG_DQ_CTRL, 32'h3);
    measure_start_latency(late_frame(a, "frame for the timing"), entry);
    setup_check(start_latency > longint'(race_wait) + 2, "the frame starts too soon after DQ_PROD to race a write");

    foreach (offsets[k]) begin
      string what = $sformatf("%s written %0d cycles from the accept cycle", race_reg == REG_FOV_GAZE ? "FOV_GAZE" : "FOV_RADII",
                              offsets[k]);
      queued_frame first = late_frame(a, "first frame");
      queued_frame second = late_frame(a, "second frame");
      first.c = (offsets[k] < 0) ? b : a;
      second.c = b;
      race_pair(first, second, entry, race_reg, old_value, new_value, offsets[k], race_wait, what);
    end
    env.apb.write(REG_DQ_CTRL, 0);
    check_no_stray("late gaze");
    fixed_fetch_pace(0);
  endtask

  // LATE_GAZE descriptor whose own gaze and radii words match neither case
  function automatic queued_frame late_frame(case_data c, string name);
    queued_frame f = new_frame(c, name, 0, 0, 1, 1, 1);
    f.words[45] = ~c.reg_value(REG_FOV_GAZE, 0) ^ 32'h0013_0017;
    f.words[46] = {16'h0003, 16'h0001};
    return f;
  endfunction

  task automatic finish_late(queued_frame f[$], int unsigned last, string what);
    watch_begin();
    watch(last, irq_bit(IRQ_FRAME_DONE) | irq_bit(IRQ_QUEUE_EMPTY), 0,
          queue_timeout(0, 0) + f.size() * env.frame_timeout(f[0].c), what);
    wait_engine_idle(what);
    settle(300, irq_bit(IRQ_FRAME_DONE) | irq_bit(IRQ_QUEUE_EMPTY), what);
    expect_count(IRQ_FRAME_DONE, f.size(), what);
    foreach (f[k]) void'(check_frame(f[k], what));
    check_last_counts(f[f.size() - 1], what);
  endtask

  // queue_format_race

  // A queued frame reads its foveation words only with DQ_CTRL.FORMAT set in its accept cycle, so a
  // DQ_CTRL write that changes FORMAT and completes in the cycle before is taken by the frame, and
  // one completing in the accept cycle or after it only by the next frame. Both descriptors carry
  // the foveation words of CASE_ON without LATE_GAZE, while the registers hold those of CASE_REGS.
  task automatic test_queue_format_race();
    case_data off = get_case("CASE_OFF");
    case_data on = get_case("CASE_ON");
    case_data regs = get_case("CASE_REGS");
    int offsets[3] = '{-1, 0, 1};
    int unsigned entry = 0;
    int unsigned ctrl_wait;
    fov_map on_map, regs_map;
    if (off == null || on == null || regs == null) return;
    same_scene(off, on);
    same_scene(off, regs);
    setup_check(!map_of(off).enable, "the foveation-off case has foveation on");
    on_map = map_of(on);
    regs_map = map_of(regs);
    setup_check(on_map.enable && regs_map.enable && on_map.inside_rays() != regs_map.inside_rays(),
                "the descriptor words and the registers do not give two different foveated frames");
    foreach (off.reg_addr[i])
      if (off.reg_addr[i] != REG_FOV_CTRL && off.reg_addr[i] != REG_FOV_GAZE && off.reg_addr[i] != REG_FOV_RADII &&
          (on.reg_value(off.reg_addr[i], 0) != off.reg_data[i] || regs.reg_value(off.reg_addr[i], 0) != off.reg_data[i]))
        tb_fail($sformatf("test setup: the cases differ at 0x%03h besides the foveation registers", off.reg_addr[i]));

    frames.delete();
    env.axi.clear_write_log();
    prepare_queue(regs, entry);
    write_fov_regs(regs);
    write_timing(REG_DQ_CTRL, 32'h0, ctrl_wait);
    measure_counter_offset(regs);
    fixed_fetch_pace(1);
    env.apb.write(REG_DQ_CTRL, 32'h3);
    measure_start_latency(new_frame(on, "frame for the timing", 0, 0, 1, 1, 0), entry);
    setup_check(start_latency > longint'(ctrl_wait) + 2, "the frame starts too soon after DQ_PROD to race a write");
    $display("DQ_CTRL write %0d cycles from setup to completion", ctrl_wait);

    for (int set = 1; set >= 0; set--) begin
      bit [31:0] old_value = set ? 32'h1 : 32'h3;
      bit [31:0] new_value = set ? 32'h3 : 32'h1;
      case_data old_case = set ? off : on;
      case_data new_case = set ? on : off;
      foreach (offsets[k]) begin
        string what = $sformatf("DQ_CTRL.FORMAT %s %0d cycles from the accept cycle", set ? "set" : "cleared", offsets[k]);
        queued_frame first = new_frame(on, "first frame", 0, 0, 1, 1, 0);
        queued_frame second = new_frame(on, "second frame", 0, 0, 1, 1, 0);
        first.c = (offsets[k] < 0) ? new_case : old_case;
        second.c = new_case;
        race_pair(first, second, entry, REG_DQ_CTRL, old_value, new_value, offsets[k], ctrl_wait, what);
      end
    end
    env.apb.write(REG_DQ_CTRL, 0);
    fixed_fetch_pace(0);

    // with LATE_GAZE the enable still comes from word 44, whatever FOV_CTRL holds
    late_enable(on, off, 0, entry);
    late_enable(on, on, 1, entry);
    check_no_stray("FORMAT race");
  endtask

  // A LATE_GAZE descriptor with word 44 set to enable, the FOV_CTRL register to its inverse and the
  // gaze and radii registers to those of c, so the frame matches expected only if it takes its
  // enable from the word.
  task automatic late_enable(case_data c, case_data expected, bit enable, ref int unsigned entry);
    queued_frame f[$];
    f.push_back(late_frame(c, $sformatf("LATE_GAZE frame with word 44 %0s and FOV_CTRL %0s", enable ? "set" : "clear",
                                        enable ? "clear" : "set")));
    f[0].words[44][0] = enable;
    f[0].c = expected;
    env.apb.write(REG_FOV_CTRL, {31'h0, !enable});
    env.apb.write(REG_FOV_GAZE, c.reg_value(REG_FOV_GAZE, 0));
    env.apb.write(REG_FOV_RADII, c.reg_value(REG_FOV_RADII, 0));
    run_ring(f, entry, 32'h3, f[0].name);
    entry = next_entry(entry);
  endtask

  // reset_fov_drain

  // a CTRL.FRAME_START write whose access phase is the first cycle out of reset
  task automatic start_at_release(string what);
    bit [31:0] data;
    bit err;
    longint first_sample;
    do begin
      @(negedge env.ctl.clk);
      #(SAMPLE_DELAY);
    end while (env.ctl.since_reset != 1);
    first_sample = env.ctl.cycle;
    env.apb.xfer(1'b1, REG_CTRL, 32'h1, 4'hF, data, err);
    if (env.apb.setup_cycle != first_sample + 1)
      tb_fail($sformatf("test setup: setup phase %0d cycles after rst_ni rose, planned 2", env.apb.setup_cycle - first_sample + 1));
    if (err) tb_fail($sformatf("%s: FRAME_START in the first cycle out of reset gave PSLVERR", what));
  endtask

  // Reset while a rate-4 work tile drains its 16 output tiles. An APB access and a frame start
  // follow in the first cycle out of reset; the start is refused for want of a scene.
  task automatic test_reset_fov_drain();
    case_data c = get_case("CASE");
    fov_map map;
    if (c == null) return;
    map = map_of(c);
    setup_check(map.work_tiles_at(4) > 0 && map.work.size() == map.work_tiles_at(4), "not every work tile at rate 4");
    env.mlp.set_latency("reset");
    env.mlp.reset_with_block = 0;
    env.prepare(c);
    for (int step = 0; step < 2; step++) begin
      string what = step == 0 ? "reset in a rate-4 drain, read first" : "reset in a rate-4 drain, frame start first";
      int unsigned target = 6 + $urandom_range(20, 0);
      longint deadline, released;
      int unsigned late = 0;
      env.clear_surfaces(c);
      env.guard_surfaces(c);
      env.start_frame();
      deadline = env.now() + longint'(env.frame_timeout(c));
      while (env.axi.write_log.size() < target && env.now() < deadline) @(negedge env.ctl.clk);
      $display("%s: reset with %0d of the first work tile's 32 bursts issued, %0d write responses outstanding", what,
               env.axi.write_log.size(), env.axi.writes_out);
      setup_check(env.axi.write_log.size() < 2 * 16 && env.axi.writes_out > 0, {what, ": the reset missed the drain"});
      env.reset_block(6, 0);
      if (step == 0) begin
        access_after_release(what);
        env.apb.write(REG_CTRL, 32'h1);
      end else begin
        start_at_release(what);
      end
      released = env.now();
      env.cycles(20);
      env.expect_irq(irq_bit(IRQ_ERR_NO_SCENE), {what, ": frame start out of reset"});
      env.apb.read_expect(REG_STATUS, 32'h8, '1, {what, ": STATUS"});
      env.apb.read_expect(REG_FOV_CTRL, 0, '1, {what, ": FOV_CTRL after reset"});
      env.apb.read_expect(REG_FOV_GAZE, 0, '1, {what, ": FOV_GAZE after reset"});
      env.apb.read_expect(REG_FOV_RADII, 0, '1, {what, ": FOV_RADII after reset"});
      env.wait_quiet_window();
      foreach (env.axi.write_log[i]) if (env.axi.write_log[i].cycle > released) late++;
      if (late != 0) tb_fail($sformatf("%s: %0d write bursts after the reset", what, late));
      env.write_case_regs(c);
      env.scene_load();
      render_fov(c, map, {what, ", frame after it"});
    end
  endtask

  // err_axi_write_fov

  // SLVERR on write responses in the middle of two rate-4 work tiles' drains: the frame completes,
  // ERR_AXI_WRITE is seen before FRAME_DONE and the image is still exact
  task automatic test_err_axi_write_fov();
    case_data c = get_case("CASE");
    fov_map map;
    bit [31:0] irq;
    longint err_seen = -1;
    string what = "rate-4 frame with write errors";
    if (c == null) return;
    map = map_of(c);
    setup_check(map.work_tiles_at(4) > 1 && map.work.size() == map.work_tiles_at(4), "not every work tile at rate 4");
    env.prepare(c);
    env.guard_surfaces(c);
    env.apb.write(REG_IRQ_ENABLE, irq_bit(IRQ_FRAME_DONE));
    env.clear_surfaces(c);
    env.axi.arm_errors();
    env.axi.wr_err_resp[5] = 1;
    env.axi.wr_err_resp[2 * c.tiles() - 9] = 1;
    env.start_frame();
    while (env.ctl.irq !== 1'b1 && env.now() < env.frame_start_cycle + longint'(env.frame_timeout(c))) begin
      env.apb.read(REG_IRQ_STATUS, irq);
      if (irq[IRQ_ERR_AXI_WRITE] && err_seen < 0) err_seen = env.apb.done_cycle;
      if (irq[IRQ_FRAME_DONE] && err_seen < 0) tb_fail({what, ": FRAME_DONE set before ERR_AXI_WRITE"});
    end
    env.wait_frame(c, env.frame_timeout(c), irq_bit(IRQ_ERR_AXI_WRITE), what);
    void'(env.sb.compare(c, what));
    check_fov_frame(c, map, what);
    $display("%s: ERR_AXI_WRITE seen at %0d, FRAME_DONE at %0d", what, err_seen, env.frame_done_cycle);
    if (err_seen < 0) tb_fail({what, ": ERR_AXI_WRITE not seen while the frame ran"});
    if (env.axi.wr_errors_sent != 2) tb_fail($sformatf("%s: %0d write errors sent, 2 planned", what, env.axi.wr_errors_sent));
    env.axi.arm_errors();
    render_fov(c, map, "rate-4 frame after write errors");
  endtask

  // start_after_load

  // A scene load ends only once every beat has landed, so a frame started in the first cycle
  // allowed after it already reads the new scene. The stale scene differs from the case's only in
  // the load's last beat, which the case's samples read, so a frame that read that beat before it
  // landed would differ from the model.
  task automatic test_start_after_load();
    case_data c = get_case("CASE");
    case_data stale = get_case("CASE_B");
    int unsigned ctrl_wait;
    int unsigned pixels[$];
    int irq_delay;
    longint set_edge, latency, r_edge, done, mlp_offset;
    bit [31:0] irq, status;
    bit [39:0] last_beat;
    string what = "frame started in the load's last cycle";
    if (c == null || stale == null) return;
    same_scene_except_last(c, stale);
    tile_differences(c, stale, pixels);
    begin
      string text = "";
      foreach (pixels[t]) text = {text, $sformatf(" %0d", pixels[t])};
      $display("pixels that the stale last beat changes, by tile in raster order:%s", text);
    end
    setup_check(pixels.size() > 0 && pixels[0] > 0, "the stale last beat changes nothing in the first work tile");
    last_beat = c.scene_base + 40'(32 * (c.scene_beats - 1));
    env.prepare(stale);
    render_fov(stale, map_of(stale), "frame of the stale scene");
    env.apb.write(REG_IRQ_ENABLE, irq_bit(IRQ_SCENE_DONE) | irq_bit(IRQ_FRAME_DONE));
    write_timing(REG_CTRL, 32'h0, ctrl_wait);

    // cycles from the last read beat to the load's last cycle
    env.load_scene_image(c);
    env.write_case_regs(c);
    arm_r_hold(last_beat);
    env.apb.write(REG_CTRL, 32'h2);
    wait_last_r(400_000);
    release_r(env.now() + 6);
    first_irq(set_edge, 20_000);
    clear_delay(irq_bit(IRQ_SCENE_DONE), irq_delay);
    latency = set_edge - 1 - irq_delay - env.axi.last_r_hold_cycle;
    $display("load's last cycle %0d cycles after its last read beat", latency);

    // the stale beat back in the tables, then the load with the start on its last cycle
    env.load_scene_image(stale);
    env.scene_load();
    env.load_scene_image(c);
    env.clear_surfaces(c);
    env.guard_surfaces(c);
    arm_r_hold(last_beat);
    env.apb.write(REG_CTRL, 32'h2);
    wait_last_r(400_000);
    r_edge = env.now() + 8 + ctrl_wait;
    env.axi.r_release_at = r_edge;
    env.mlp.clear_stats();
    mlp_offset = env.mlp.cyc - env.now();
    write_at(REG_CTRL, 32'h1, r_edge + latency, ctrl_wait, done);
    while (env.now() <= r_edge + latency + 2) env.cycles(1);
    if (env.axi.last_r_hold_cycle != r_edge || done != r_edge + latency)
      tb_fail($sformatf("%s: test setup missed its timing, beat at %0d (planned %0d), write at %0d (planned %0d)",
                        what, env.axi.last_r_hold_cycle, r_edge, done, r_edge + latency));
    env.read_status(status);
    env.apb.read(REG_IRQ_STATUS, irq);
    env.apb.write(REG_IRQ_STATUS, irq);
    if (irq != irq_bit(IRQ_SCENE_DONE) || !status[STATUS_FRAME_BUSY])
      tb_fail($sformatf("%s: IRQ_STATUS %s, STATUS 0x%02h, the start should be accepted", what, irq_text(irq), status));
    env.frame_start_cycle = done;
    env.wait_frame(c, env.frame_timeout(c), 0, what);
    void'(env.sb.compare(c, what));
    env.report_frame(what);
    if (env.mlp.first_hs < 0) tb_fail({what, ": no MLP request"});
    else
      $display("%s: first MLP request %0d cycles after the start write, %0d after the last read beat", what,
               env.mlp.first_hs - mlp_offset - done, env.mlp.first_hs - mlp_offset - r_edge);
  endtask

  // same registers, and scenes that differ in the last beat alone
  function automatic void same_scene_except_last(case_data a, case_data b);
    int unsigned differ = 0;
    bit same_regs = a.reg_addr.size() == b.reg_addr.size();
    foreach (a.reg_addr[i])
      if (same_regs && (a.reg_addr[i] != b.reg_addr[i] || a.reg_data[i] != b.reg_data[i])) same_regs = 0;
    setup_check(same_regs && a.tiles() == b.tiles(), $sformatf("cases %s and %s differ in their registers", a.dir, b.dir));
    setup_check(a.scene.size() == b.scene.size() && a.scene_beats == a.scene.size(), "the scenes differ in size");
    foreach (a.scene[i]) if (i < b.scene.size() && a.scene[i] != b.scene[i]) differ++;
    setup_check(differ == 1 && a.scene[a.scene.size() - 1] != b.scene[b.scene.size() - 1],
                $sformatf("cases %s and %s differ in %0d scene beats, the last one alone was planned", a.dir, b.dir, differ));
  endfunction

  // pixels whose color or depth differs between two cases' expected surfaces, by tile
  function automatic void tile_differences(case_data a, case_data b, output int unsigned counts[$]);
    counts.delete();
    for (int unsigned tile = 0; tile < a.tiles(); tile++) begin
      int unsigned count = 0;
      for (int unsigned p = 0; p < TILE_PIXELS; p++) begin
        int unsigned color = tile * RGBA_TILE_BEATS + p / 4;
        int unsigned depth = tile * DEPTH_TILE_BEATS + p / 16;
        if (a.exp_rgba[color][64*(p%4)+:64] != b.exp_rgba[color][64*(p%4)+:64] ||
            a.exp_depth[depth][16*(p%16)+:16] != b.exp_depth[depth][16*(p%16)+:16])
          count++;
      end
      counts.push_back(count);
    end
  endfunction

endclass
