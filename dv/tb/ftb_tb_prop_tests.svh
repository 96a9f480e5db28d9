class ftb_prop_tests extends ftb_hint_race_tests;

  localparam string PROP_TESTS[13] = '{"proposal_small", "proposal_wmin0", "proposal_wmin0_soft", "proposal_wmin_max", "proposal_profiles", "proposal_sheets",
                                       "proposal_hints", "proposal_toggle", "proposal_corners", "proposal_corners_b",
                                       "reset_proposal", "queue_versions_proposal", "proposal_figures"};

  function new(ftb_env env);
    super.new(env);
  endfunction

  virtual function bit owns(string name);
    return name inside {PROP_TESTS} || super.owns(name);
  endfunction

  virtual function longint unsigned watchdog(string name);
    if (name inside {"proposal_figures"}) return 64'd60_000_000;
    if (name inside {"proposal_profiles", "proposal_hints", "proposal_wmin0_soft"}) return 64'd30_000_000;
    if (name inside {PROP_TESTS}) return 64'd12_000_000;
    return super.watchdog(name);
  endfunction

  virtual task hint_dispatch(string name, output bit known);
    known = 1;
    case (name)
      "proposal_small":          test_proposal_small();
      "proposal_wmin0":          test_proposal_wmin0("SMALL");
      "proposal_wmin0_soft":     test_proposal_wmin0("SOFT");
      "proposal_wmin_max":       test_proposal_cases('{"CASE_SMALL", "CASE_SOFT", "CASE_INF"});
      "proposal_profiles":       test_proposal_profiles();
      "proposal_sheets":         test_proposal_sheets();
      "proposal_hints":          test_proposal_hints();
      "proposal_toggle":         test_proposal_toggle();
      "proposal_corners":        test_proposal_cases('{"CASE_TERM_P1", "CASE_TERM_P2", "CASE_TP", "CASE_ZERO", "CASE_N0"});
      "proposal_corners_b":      test_proposal_cases('{"CASE_END", "CASE_SPEC", "CASE_INF", "CASE_NAN", "CASE_BRICK",
                                                         "CASE_SAT", "CASE_SAT_W"});
      "reset_proposal":          test_reset_proposal();
      "queue_versions_proposal": test_queue_versions_proposal();
      "proposal_figures":        test_proposal_figures();
      default:                   super.hint_dispatch(name, known);
    endcase
  endtask

  // CONTACT fields of a case

  function automatic bit [31:0] contact_of(case_data c);
    return c.reg_value(REG_CONTACT, 32'h7);
  endfunction

  function automatic bit prop_enabled(case_data c);
    bit [31:0] contact = contact_of(c);
    return contact[CONTACT_PROPOSAL_BIT];
  endfunction

  function automatic int unsigned prop_p(case_data c);
    bit [31:0] contact = contact_of(c);
    return contact[CONTACT_P_LSB +: PROP_P_W];
  endfunction

  function automatic int unsigned prop_wmin(case_data c);
    bit [31:0] contact = contact_of(c);
    return contact[CONTACT_WMIN_LSB +: WMIN_W];
  endfunction

  function automatic string setting(case_data c);
    if (!prop_enabled(c)) return "proposals off";
    return $sformatf("P %0d WMIN 0x%04h", prop_p(c), prop_wmin(c));
  endfunction

  // every register but CONTACT alike in the two cases
  function automatic bit differ_in_contact_only(case_data a, case_data b);
    bit [11:0] addrs[$];
    for (case_data c = a; c != null; c = c.prior) foreach (c.reg_addr[i]) addrs.push_back(c.reg_addr[i]);
    for (case_data c = b; c != null; c = c.prior) foreach (c.reg_addr[i]) addrs.push_back(c.reg_addr[i]);
    foreach (addrs[i])
      if (addrs[i] != REG_CONTACT && a.reg_value(addrs[i], 0) != b.reg_value(addrs[i], 0)) return 0;
    return 1;
  endfunction

  function automatic bit same_expected(case_data a, case_data b);
    return a.exp_rgba == b.exp_rgba && a.exp_depth == b.exp_depth;
  endfunction

  // frames

  // A case's frame against the model, its registers written over the reset values so that no
  // field of an earlier case is left behind.
  task automatic render_prop(case_data c, string what);
    prepare_view(c);
    env.render(c, $sformatf("%s (%s, %s)", what, c.dir, setting(c)));
    report_heads(c, what);
  endtask

  task automatic report_heads(case_data c, string what);
    $display("%s: PERF proposal %0d main %0d, model %0d and %0d, %0d rays terminated", what, env.perf["proposal"],
             env.perf["main"], c.counts.exists("proposal") ? c.counts["proposal"] : 0,
             c.counts.exists("main") ? c.counts["main"] : 0, env.perf["terminated"]);
    if (prop_enabled(c) && c.counts["hits"] > 0 && env.perf["proposal"] == 0)
      tb_fail($sformatf("%s: no proposal sample in a frame with the proposal pass and %0d hit rays", what,
                        c.counts["hits"]));
    if (!c.counts.exists("proposal") || !c.counts.exists("main")) return;

    // proposal samples are never squashed, main samples may be issued and then squashed
    if (env.perf["proposal"] != c.counts["proposal"])
      tb_fail($sformatf("%s: PERF proposal %0d, model %0d", what, env.perf["proposal"], c.counts["proposal"]));
    if (env.perf["main"] < c.counts["main"] || (env.perf["squashed"] == 0 && env.perf["main"] != c.counts["main"]))
      tb_fail($sformatf("%s: PERF main %0d with %0d squashed, model %0d composited", what, env.perf["main"],
                        env.perf["squashed"], c.counts["main"]));
  endtask

  // pixels whose alpha is not zero in the frame without proposals and zero in this one
  function automatic int unsigned lost_pixels(case_data c, case_data plain);
    int unsigned lost = 0;
    foreach (plain.exp_rgba[i]) begin
      bit [255:0] seen = env.axi.read_beat(c.rgba_base + 40'(32 * i));
      for (int k = 0; k < 4; k++)
        if (plain.exp_rgba[i][64*k+48 +: 16] != 0 && seen[64*k+48 +: 16] == 0) lost++;
    end
    return lost;
  endfunction

  task automatic test_proposal_cases(string plusargs[$]);
    foreach (plusargs[i]) begin
      case_data c = get_case(plusargs[i]);
      if (c == null) return;
      setup_check(prop_enabled(c), $sformatf("%s has the proposal pass off", c.dir));
      render_prop(c, plusargs[i]);
      if (plusargs[i] inside {"CASE_TERM_P1", "CASE_TERM_P2"} && env.perf["terminated"] == 0)
        tb_fail($sformatf("%s: no ray terminated", plusargs[i]));
      if (plusargs[i] == "CASE_ZERO") begin
        setup_check(c.counts["main"] == 0, $sformatf("%s: the model composites %0d main samples", c.dir, c.counts["main"]));
        if (env.perf["main"] != 0) tb_fail($sformatf("%s: %0d main samples with every code zero", plusargs[i], env.perf["main"]));
      end
    end
  endtask

  // proposal_wmin0

  // With WMIN zero every frame equals the frame without proposals, at every P, on the small
  // content frame or on the soft medium.
  task automatic test_proposal_wmin0(string group);
    string groups[1] = '{group};
    foreach (groups[g]) begin
      case_data plain = get_case({"CASE_", groups[g], "_OFF"});
      if (plain == null) return;
      setup_check(!prop_enabled(plain), $sformatf("%s has the proposal pass on", plain.dir));
      render_prop(plain, $sformatf("%s without proposals", groups[g]));
      for (int p = 0; p <= PROP_P_MAX; p++) begin
        string what = $sformatf("%s at P %0d, WMIN 0", groups[g], p);
        case_data c = get_case($sformatf("CASE_%s_P%0d", groups[g], p));
        if (c == null) return;
        setup_check(prop_enabled(c) && prop_p(c) == p && prop_wmin(c) == 0 && differ_in_contact_only(c, plain),
                    $sformatf("%s is not the frame of %s with P %0d and WMIN 0", c.dir, plain.dir, p));
        setup_check(same_expected(c, plain), $sformatf("the model's frames of %s and %s differ", c.dir, plain.dir));
        render_prop(c, what);
        void'(env.sb.compare(plain, {what, ", against the frame without proposals"}));
      end
    end
  endtask

  // proposal_small

  // The small content frame at P 2 with WMIN zero, equal to the frame without proposals, then at
  // WMIN 0x0800.
  task automatic test_proposal_small();
    case_data plain = get_case("CASE_OFF");
    case_data zero = get_case("CASE_W0");
    case_data above = get_case("CASE");
    if (plain == null || zero == null || above == null) return;
    setup_check(prop_wmin(zero) == 0 && prop_wmin(above) != 0 && differ_in_contact_only(zero, plain) &&
                differ_in_contact_only(above, plain), "the cases are not the small frame with proposals");
    setup_check(same_expected(zero, plain) && !same_expected(above, plain), "the model's frames of the cases");
    render_prop(zero, "small frame at WMIN 0");
    void'(env.sb.compare(plain, "small frame at WMIN 0, against the frame without proposals"));
    render_prop(above, "small frame above WMIN 0");
  endtask

  // proposal_profiles

  // Frames with proposals on at three settings on the small content frame and two on the soft
  // medium, each right after a frame whose rays all terminated at their first sample, under every
  // MLP latency profile and once with slow AXI responses.
  task automatic test_proposal_profiles();
    string mlp_profiles[5] = '{"short", "inorder", "random", "fixed256", "random"};
    string axi_profiles[5] = '{"default", "default", "default", "quick", "slow"};
    string plusargs[6] = '{"CASE_A", "CASE_B", "CASE_C", "CASE_TERM_P", "SOFT_A", "SOFT_B"};
    case_data term = get_case("CASE_TERM");
    case_data c[6];
    if (term == null) return;
    foreach (plusargs[i]) begin
      c[i] = get_case(plusargs[i]);
      if (c[i] == null) return;
      setup_check(prop_enabled(c[i]), $sformatf("%s has the proposal pass off", c[i].dir));
    end
    setup_check(term.reg_value(REG_T_THRESH, 32'h347) > 32'h80_0000 && !prop_enabled(term),
                $sformatf("%s does not end every ray at its first sample without proposals", term.dir));
    setup_check(term.counts["terminated"] > 0, $sformatf("%s terminates no ray", term.dir));
    // the soft medium's wall terminates its rays, so its frames follow one another
    foreach (mlp_profiles[r]) begin
      string run = $sformatf("MLP %s, AXI %s", mlp_profiles[r], axi_profiles[r]);
      env.mlp.set_latency(mlp_profiles[r]);
      env.axi.set_timing(axi_profiles[r]);
      foreach (c[i]) begin
        if (plusargs[i].substr(0, 3) == "CASE") render_prop(term, {run, ", rays terminated"});
        render_prop(c[i], $sformatf("%s, %s", run, plusargs[i]));
      end
    end
    env.mlp.set_latency("random");
    env.axi.set_timing("default");
  endtask

  // proposal_sheets

  // Thin sheets whose anchors fall at every offset within an interval, at every P. With WMIN zero
  // the frame equals the frame without proposals; above it every pixel that shows a sheet without
  // proposals still shows one.
  task automatic test_proposal_sheets();
    case_data plain = get_case("CASE_OFF");
    if (plain == null) return;
    render_prop(plain, "sheets without proposals");
    for (int p = 0; p <= PROP_P_MAX; p++) begin
      case_data zero = get_case($sformatf("CASE_W0_P%0d", p));
      case_data above = get_case($sformatf("CASE_P%0d", p));
      int unsigned lost;
      if (zero == null || above == null) return;
      setup_check(prop_p(zero) == p && prop_wmin(zero) == 0 && prop_p(above) == p && prop_wmin(above) != 0 &&
                  differ_in_contact_only(zero, plain) && differ_in_contact_only(above, plain),
                  $sformatf("%s and %s are not the sheets at P %0d", zero.dir, above.dir, p));
      setup_check(same_expected(zero, plain), $sformatf("the model's frames of %s and %s differ", zero.dir, plain.dir));
      render_prop(zero, $sformatf("sheets at P %0d, WMIN 0", p));
      void'(env.sb.compare(plain, $sformatf("sheets at P %0d, WMIN 0, against the frame without proposals", p)));
      render_prop(above, $sformatf("sheets at P %0d, WMIN 0x%04h", p, prop_wmin(above)));
      lost = lost_pixels(above, plain);
      if (lost != 0)
        tb_fail($sformatf("sheets at P %0d, WMIN 0x%04h: %0d pixels lost the sheets they show without proposals", p,
                          prop_wmin(above), lost));
    end
  endtask

  // proposal_hints

  // Ten hinted frames at one pose with proposals on, at WMIN zero and above, each equal to the
  // unhinted first frame.
  task automatic test_proposal_hints();
    string plusargs[3] = '{"CASE", "CASE_B", "CASE_C"};
    check_views_on(plusargs);
    test_hint_fixed("proposal_hints");
  endtask

  function automatic void check_views_on(string plusargs[3]);
    int unsigned above = 0;
    foreach (plusargs[i]) begin
      case_data c = get_case(plusargs[i]);
      if (c == null) return;
      setup_check(prop_enabled(c), $sformatf("%s has the proposal pass off", c.dir));
      if (prop_wmin(c) != 0) above++;
    end
    setup_check(above > 0 && above < 3, "the views are not at WMIN zero and above");
  endfunction

  // proposal_toggle

  // The proposal pass turned on and off between consecutive frames with foveation and INT8
  // levels, from CONTACT alone, from version 4 descriptors at FORMAT 4 and 7, and from the same
  // descriptors at version 3, which renders every frame without proposals.
  task automatic test_proposal_toggle();
    case_data off = get_case("CASE_OFF");
    case_data on = get_case("CASE_ON");
    case_data on_b = get_case("CASE_ON_B");
    case_data order[6];
    queued_frame f[$];
    int unsigned first = 3;
    bit [2:0] formats[2] = '{DESC_VERSION_PROPOSAL, 3'd7};
    if (off == null || on == null || on_b == null) return;
    env.axi.clear_write_log();
    setup_check(!prop_enabled(off) && prop_enabled(on) && prop_enabled(on_b), "the cases' proposal settings");
    setup_check(differ_in_contact_only(on, off) && differ_in_contact_only(on_b, off),
                "the cases differ in more than CONTACT");
    setup_check(map_of(off).enable && int8_levels(off) > 0, "the cases are not foveated with INT8 levels");
    setup_check(!same_expected(on, off) && !same_expected(on_b, off) && !same_expected(on, on_b),
                "the settings give equal images");
    order = '{off, on, on_b, off, on, off};

    prepare_view(off);
    foreach (order[k]) begin
      string what = $sformatf("frame %0d from the registers (%s)", k, setting(order[k]));
      env.apb.write(REG_CONTACT, contact_of(order[k]));
      render_fov(order[k], map_of(order[k]), what);
      report_heads(order[k], what);
    end

    env.axi.clear_write_log();
    setup_ring(first);
    env.apb.write(REG_IRQ_ENABLE, IRQ_ALL);
    env.apb.write(REG_CONTACT, contact_of(on_b));
    foreach (formats[v]) begin
      f.delete();
      foreach (order[k])
        f.push_back(new_frame(order[k], $sformatf("frame %0d (%s)", k, setting(order[k])), 0, 0, k % 2,
                              DESC_VERSION_PROPOSAL, 1'($urandom())));
      run_ring(f, first, dq_ctrl_value(formats[v]), $sformatf("proposals toggled in a ring at FORMAT %0d", formats[v]));
      check_last_heads(f[f.size() - 1], $sformatf("ring at FORMAT %0d", formats[v]));
      first = next_entry(first, f.size());
    end

    f.delete();
    foreach (order[k]) begin
      queued_frame g = new_frame(order[k], $sformatf("frame %0d with the words of %s at version 3", k, order[k].dir), 0,
                                 0, 1, DESC_VERSION_HINT, 1'($urandom()));
      g.c = off;
      f.push_back(g);
    end
    run_ring(f, first, dq_ctrl_value(DESC_VERSION_HINT), "proposal words in a ring at version 3");
    check_last_heads(f[f.size() - 1], "ring at version 3");
    env.apb.read_expect(REG_CONTACT, contact_of(on_b), '1, "CONTACT after the rings");
    check_no_stray("proposals toggled in the queue");
  endtask

  // head counters of a ring's last frame against the model and against PERF_ISSUED
  task automatic check_last_heads(queued_frame f, string what);
    bit [31:0] proposal, main, issued;
    env.apb.read(REG_PERF_PROPOSAL, proposal);
    env.apb.read(REG_PERF_MAIN, main);
    env.apb.read(REG_PERF_ISSUED, issued);
    if (proposal + main != issued)
      tb_fail($sformatf("%s: PERF proposal %0d plus main %0d, issued %0d", what, proposal, main, issued));
    if (f.c.counts.exists("proposal") && proposal != 32'(f.c.counts["proposal"]))
      tb_fail($sformatf("%s, %s: PERF proposal %0d, model %0d", what, frame_label(f), proposal, f.c.counts["proposal"]));
    if (f.c.counts.exists("main") && main < 32'(f.c.counts["main"]))
      tb_fail($sformatf("%s, %s: PERF main %0d below the model's %0d", what, frame_label(f), main, f.c.counts["main"]));
  endtask

  // reset_proposal

  // Reset from the flop in a frame with proposal and main samples outstanding at the MLP, which
  // keeps running, then an APB read and a frame start, or the start alone, in the first cycle
  // out of reset. The start is refused for want of a scene, and a frame after a reload is exact.
  task automatic test_reset_proposal();
    case_data c = get_case("CASE");
    if (c == null) return;
    setup_check(prop_enabled(c), $sformatf("%s has the proposal pass off", c.dir));
    env.mlp.set_latency("reset");
    env.mlp.reset_with_block = 0;
    prepare_view(c);
    for (int step = 0; step < 2; step++) begin
      string what = step == 0 ? "reset in a proposal frame, read first" : "reset in a proposal frame, frame start first";
      longint released, deadline;
      int unsigned late = 0;
      env.clear_surfaces(c);
      env.start_frame();
      deadline = env.now() + 400_000;
      while (!(env.mlp.count_outstanding_head(1) >= 8 && env.mlp.count_outstanding_head(0) >= 8) &&
             env.now() < deadline)
        @(negedge env.ctl.clk);
      setup_check(env.mlp.count_outstanding_head(1) >= 8 && env.mlp.count_outstanding_head(0) >= 8,
                  "no cycle with proposal and main samples outstanding at once");
      $display("%s: reset with %0d proposal and %0d main samples outstanding at the MLP, %0d AXI writes", what,
               env.mlp.count_outstanding_head(1), env.mlp.count_outstanding_head(0), env.axi.writes_out);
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
      env.apb.read_expect(REG_CONTACT, 32'h7, '1, {what, ": CONTACT after reset"});
      env.apb.read_expect(REG_PERF_PROPOSAL, 32'h0, '1, {what, ": PERF_PROPOSAL after reset"});
      env.apb.read_expect(REG_PERF_MAIN, 32'h0, '1, {what, ": PERF_MAIN after reset"});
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
      report_heads(c, {what, ", frame after it"});
    end
  endtask

  // queue_versions_proposal

  // Rings at versions 0 to 4, and at FORMAT 7, of descriptors written from a case with proposals
  // on. Bits 31:4 of word 39 are random below version 4, so those frames render as the case
  // without proposals, and at version 4 the bits that CONTACT does not keep are random. Below
  // version 3 the hint words ask for hints, which those versions ignore.
  task automatic test_queue_versions_proposal();
    case_data on = get_case("CASE");
    case_data off = get_case("CASE_OFF");
    int unsigned entry = 1;
    bit [31:0] held = 32'h0000_0015;
    if (on == null || off == null) return;
    setup_check(prop_enabled(on) && prop_wmin(on) != 0 && !prop_enabled(off) && differ_in_contact_only(on, off),
                $sformatf("%s is not %s with proposals on above WMIN zero", on.dir, off.dir));
    setup_check(!same_expected(on, off), "the cases give equal images");
    prepare_queue(off, entry);
    // the registers hold a setting that no descriptor may take
    env.apb.write(REG_CONTACT, held);
    for (int version = 0; version <= 7; version++) begin
      queued_frame f[$];
      if (version > DESC_VERSION_PROPOSAL && version < 7) continue;
      for (int k = 0; k < 2; k++) begin
        queued_frame g = new_frame(on, $sformatf("frame %0d at version %0d", k, version), 0, 0, k, 3'(version),
                                   1'($urandom()));
        if (version < DESC_VERSION_PROPOSAL) begin
          g.words[39][31:4] = 28'($urandom());
          if (k == 0) g.words[39] = contact_of(on);
          g.c = off;
        end else begin
          g.words[39][15:7] = 9'($urandom());
        end
        if (version < DESC_VERSION_HINT) ignored_hint_words(g, k);
        else neutral_hint_words(g);
        f.push_back(g);
      end
      run_versions_ring(f, entry, 3'(version), $sformatf("ring at version %0d", version));
      check_last_heads(f[f.size() - 1], $sformatf("ring at version %0d", version));
      entry = next_entry(entry, 2);
    end
    env.apb.read_expect(REG_CONTACT, held, '1, "CONTACT after the rings");
    check_no_stray("descriptor versions with proposal fields");
  endtask

  // proposal_figures

  // The content frame and the soft medium without proposals and at two settings each, with the
  // samples of each pass per ray, frame cycles, the encoder issue fraction, the squash fraction
  // and the lane counters, and each figure beside the frame without proposals.
  task automatic test_proposal_figures();
    string groups[2] = '{"CASE", "SOFT"};
    string settings[3] = '{"_OFF", "_A", "_B"};
    string names[2] = '{"content", "soft"};
    foreach (groups[g]) begin
      bit [31:0] plain[string];
      foreach (settings[s]) begin
        string prefix = $sformatf("proposal_%s%s", names[g], settings[s].tolower());
        case_data c = get_case({groups[g], settings[s]});
        if (c == null) return;
        setup_check(prop_enabled(c) == (s > 0), $sformatf("%s: proposal pass %0b", c.dir, prop_enabled(c)));
        prepare_view(c);
        $display("NOTE %s case %s, %s", prefix, c.dir, setting(c));
        render_counted(c, {prefix, " frame"}, prefix);
        report_heads(c, prefix);
        content_metrics(prefix);
        env.metric({prefix, "_proposal_per_ray"}, env.ratio(env.perf["proposal"], env.perf["rays"]));
        env.metric({prefix, "_main_per_ray"}, env.ratio(env.perf["main"], env.perf["rays"]));
        for (int lane = 0; lane < NUM_LANES; lane++)
          foreach (LANE_FIELD_NAMES[i]) begin
            string name = $sformatf("lane%0d_%s", lane, LANE_FIELD_NAMES[i]);
            env.metric({prefix, "_", name}, real'(env.perf[name]));
          end
        if (s == 0) begin
          plain = env.perf;
        end else begin
          string counters[5] = '{"cycles", "issued", "squashed", "enc_issue", "segments"};
          foreach (counters[i])
            env.metric({prefix, "_", counters[i], "_vs_off"}, env.ratio(env.perf[counters[i]], plain[counters[i]]));
        end
      end
    end
  endtask

endclass
