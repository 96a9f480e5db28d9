localparam bit [31:0] IRQ_ALL = (32'd1 << NUM_IRQ) - 1;

function automatic bit [31:0] irq_bit(irq_bit_e which);
  return 32'd1 << int'(which);
endfunction

function automatic string irq_names(bit [31:0] bits);
  string names[NUM_IRQ] = '{"FRAME_DONE", "SCENE_DONE", "ERR_MLP_TAG", "ERR_AXI_READ", "ERR_AXI_WRITE",
                            "ERR_NO_SCENE", "ERR_ORIGIN", "ERR_LOAD_BUSY", "ERR_START_BUSY",
                            "QUEUE_EMPTY", "ERR_DESC_READ", "ERR_DESC_BAD", "ERR_QUEUE_BUSY", "ERR_SCALE",
                            "ERR_HINT_OVERLAP", "ERR_HINT_READ"};
  string text = "";
  for (int i = 0; i < NUM_IRQ; i++)
    if (bits[i]) text = (text == "") ? names[i] : {text, "|", names[i]};
  if (bits[31:NUM_IRQ] != 0) text = {text, $sformatf("|reserved 0x%0h", bits[31:NUM_IRQ])};
  return (text == "") ? "none" : text;
endfunction

class scoreboard;

  axi_mem mem;
  int unsigned max_report = 8;
  int unsigned frames_checked;

  function new(axi_mem mem);
    this.mem = mem;
  endfunction

  function automatic void describe_color(case_data c, int unsigned beat, bit [255:0] exp_beat,
                                         bit [255:0] seen_beat, ref int unsigned reported);
    for (int k = 0; k < 4; k++) begin
      bit [63:0] e = exp_beat[64*k +: 64];
      bit [63:0] s = seen_beat[64*k +: 64];
      if (e != s && reported < max_report) begin
        int unsigned tile = beat / RGBA_TILE_BEATS;
        int unsigned pix  = (beat % RGBA_TILE_BEATS) * 4 + k;
        $display("  color tile (%0d,%0d) x %0d y %0d: expected R %04h G %04h B %04h A %04h, seen R %04h G %04h B %04h A %04h",
                 tile % c.tiles_x, tile / c.tiles_x, pix % 16, pix / 16,
                 e[15:0], e[31:16], e[47:32], e[63:48], s[15:0], s[31:16], s[47:32], s[63:48]);
        reported++;
      end
    end
  endfunction

  function automatic void describe_depth(case_data c, int unsigned beat, bit [255:0] exp_beat,
                                         bit [255:0] seen_beat, ref int unsigned reported);
    for (int k = 0; k < 16; k++) begin
      bit [15:0] e = exp_beat[16*k +: 16];
      bit [15:0] s = seen_beat[16*k +: 16];
      if (e != s && reported < max_report) begin
        int unsigned tile = beat / DEPTH_TILE_BEATS;
        int unsigned pix  = (beat % DEPTH_TILE_BEATS) * 16 + k;
        $display("  depth tile (%0d,%0d) x %0d y %0d: expected %04h, seen %04h",
                 tile % c.tiles_x, tile / c.tiles_x, pix % 16, pix / 16, e, s);
        reported++;
      end
    end
  endfunction

  // both surfaces against the model, every beat written exactly once, or times over for
  // frames run again on the same surfaces
  function automatic bit compare(case_data c, string what, int unsigned times = 1);
    int unsigned bad_color = 0, bad_depth = 0, unwritten = 0, rewritten = 0, stray = 0;
    int unsigned reported = 0;
    int unsigned color_bursts = 0, depth_bursts = 0, hint_bursts = 0;
    bit hints_ok;

    foreach (mem.write_log[i]) begin
      bit [39:0] addr = mem.write_log[i].addr;
      if (mem.write_log[i].len == 63 && addr >= c.rgba_base && addr < c.rgba_base + 40'(c.rgba_beats * 32))
        color_bursts++;
      else if (mem.write_log[i].len == 15 && addr >= c.depth_base && addr < c.depth_base + 40'(c.depth_beats * 32))
        depth_bursts++;
      else if (c.hint_write && mem.write_log[i].len == 0 && addr >= c.hint_base &&
               addr < c.hint_base + 40'(c.tiles() * 32))
        hint_bursts++;
      else begin
        stray++;
        if (stray <= 4) $display("  write burst outside both surfaces at %s len %0d", hex40(addr), mem.write_log[i].len);
      end
    end

    for (int unsigned i = 0; i < c.rgba_beats; i++) begin
      bit [39:0] addr = c.rgba_base + 40'(32 * i);
      bit [34:0] key = addr[39:5];
      if (!mem.beat_writes.exists(key)) begin
        unwritten++;
        if (unwritten <= 4) $display("  color beat %0d (tile %0d) never written", i, i / RGBA_TILE_BEATS);
        continue;
      end
      if (mem.beat_writes[key] != times) rewritten++;
      if (mem.mem[key] != c.exp_rgba[i]) begin
        bad_color++;
        describe_color(c, i, c.exp_rgba[i], mem.mem[key], reported);
      end
    end
    for (int unsigned i = 0; i < c.depth_beats; i++) begin
      bit [39:0] addr = c.depth_base + 40'(32 * i);
      bit [34:0] key = addr[39:5];
      if (!mem.beat_writes.exists(key)) begin
        unwritten++;
        if (unwritten <= 4) $display("  depth beat %0d (tile %0d) never written", i, i / DEPTH_TILE_BEATS);
        continue;
      end
      if (mem.beat_writes[key] != times) rewritten++;
      if (mem.mem[key] != c.exp_depth[i]) begin
        bad_depth++;
        describe_depth(c, i, c.exp_depth[i], mem.mem[key], reported);
      end
    end
    frames_checked++;
    hints_ok = compare_hints(c, what, times, hint_bursts);
    if (bad_color || bad_depth || unwritten || rewritten || stray ||
        color_bursts != times * c.tiles() || depth_bursts != times * c.tiles()) begin
      tb_fail($sformatf("%s: %0d color and %0d depth beats differ from the model, %0d unwritten, %0d written other than %0d times, %0d stray bursts, %0d color and %0d depth bursts for %0d tiles",
                        what, bad_color, bad_depth, unwritten, rewritten, times, stray, color_bursts,
                        depth_bursts, c.tiles()));
      return 0;
    end
    $display("%s: color and depth surfaces match the model (%0d tiles)", what, c.tiles());
    return hints_ok;
  endfunction

  // the hint surface against the model, one beat a tile, each written exactly times over
  function automatic bit compare_hints(case_data c, string what, int unsigned times, int unsigned bursts);
    int unsigned bad = 0, unwritten = 0, rewritten = 0, reported = 0;
    if (!c.hint_write) return 1;
    for (int unsigned n = 0; n < c.tiles(); n++) begin
      bit [39:0] addr = c.hint_base + 40'(32 * n);
      bit [34:0] key = addr[39:5];
      if (!mem.beat_writes.exists(key)) begin
        unwritten++;
        if (unwritten <= 4) $display("  hint beat of tile (%0d,%0d) never written", n % c.tiles_x, n / c.tiles_x);
        continue;
      end
      if (mem.beat_writes[key] != times) rewritten++;
      if (mem.mem[key] != c.exp_hint[n]) begin
        bad++;
        for (int k = 0; k < 16; k++)
          if (mem.mem[key][16*k +: 16] != c.exp_hint[n][16*k +: 16] && reported < max_report) begin
            $display("  hint tile (%0d,%0d) block (%0d,%0d): expected front %04h code %0d, seen front %04h code %0d",
                     n % c.tiles_x, n / c.tiles_x, k % 4, k / 4, c.exp_hint[n][16*k+2 +: 14],
                     c.exp_hint[n][16*k +: 2], mem.mem[key][16*k+2 +: 14], mem.mem[key][16*k +: 2]);
            reported++;
          end
      end
    end
    if (bad || unwritten || rewritten || bursts != times * c.tiles()) begin
      tb_fail($sformatf("%s: %0d hint beats differ from the model, %0d unwritten, %0d written other than %0d times, %0d hint bursts for %0d tiles",
                        what, bad, unwritten, rewritten, times, bursts, c.tiles()));
      return 0;
    end
    $display("%s: hint surface matches the model (%0d tiles)", what, c.tiles());
    return 1;
  endfunction

  // surfaces of two runs against each other
  function automatic void snapshot(case_data c, ref bit [255:0] color[], ref bit [255:0] depth[]);
    color = new[c.rgba_beats];
    depth = new[c.depth_beats];
    foreach (color[i]) color[i] = mem.read_beat(c.rgba_base + 40'(32 * i));
    foreach (depth[i]) depth[i] = mem.read_beat(c.depth_base + 40'(32 * i));
  endfunction

  function automatic bit same_as(case_data c, bit [255:0] color[], bit [255:0] depth[], string what);
    int unsigned diffs = 0;
    foreach (color[i]) if (mem.read_beat(c.rgba_base + 40'(32 * i)) != color[i]) diffs++;
    foreach (depth[i]) if (mem.read_beat(c.depth_base + 40'(32 * i)) != depth[i]) diffs++;
    if (diffs != 0) begin
      tb_fail($sformatf("%s: %0d beats differ from the first run", what, diffs));
      return 0;
    end
    return 1;
  endfunction

endclass

class ftb_env;

  virtual ftb_ctl_if ctl;
  apb_driver apb;
  axi_mem    axi;
  mlp_model  mlp;
  scoreboard sb;

  longint unsigned watchdog_cycles = 2_000_000;
  string   test_name;

  // last frame
  longint  frame_start_cycle;
  longint  frame_done_cycle;
  longint  w_ready_at_start, live_at_start, w_ready_at_done, live_at_done;
  bit [31:0] perf[string];

  function new(virtual ftb_ctl_if ctl, virtual ftb_apb_if apb_vif, virtual ftb_axi_if axi_vif,
               virtual ftb_mlp_if mlp_vif);
    this.ctl = ctl;
    apb = new(apb_vif, ctl);
    axi = new(axi_vif, ctl);
    mlp = new(mlp_vif, ctl);
    sb  = new(axi);
  endfunction

  task automatic start();
    apb.idle();
    fork
      apb.monitor();
      axi.run();
      mlp.run();
      watchdog();
    join_none
  endtask

  task automatic watchdog();
    forever begin
      @(posedge ctl.clk);
      if (ctl.cycle > watchdog_cycles) begin
        tb_fail($sformatf("watchdog: %0d cycles without the test ending", watchdog_cycles));
        finish();
      end
    end
  endtask

  task automatic cycles(int unsigned n);
    repeat (n) @(negedge ctl.clk);
  endtask

  function automatic longint now();
    return ctl.cycle;
  endfunction

  task automatic finish();
    axi.report_overlap();
    if (fail_count == 0) begin
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED %s: %0d failures, first: %s", test_name, fail_count, fail_first);
      $fatal(1, "test %s failed", test_name);
    end
  endtask

  // reset, held through the flop unless async is set
  task automatic reset_block(int unsigned hold_cycles = 8, bit async = 0);
    if (async) begin
      // assert away from the sample point and the rising edge
      @(negedge ctl.clk);
      if (chance(50)) #(pick_range(1, 2));
      else #(pick_range(6, 9));
      ctl.rst_async_n = 1'b0;
    end else begin
      @(negedge ctl.clk);
      ctl.rst_req_n = 1'b0;
    end
    repeat (hold_cycles) @(negedge ctl.clk);
    ctl.rst_req_n = 1'b0;
    @(negedge ctl.clk);
    ctl.rst_async_n = 1'b1;
    ctl.rst_req_n = 1'b1;
  endtask

  // until the first sample point at which the block may respond
  task automatic wait_reset_done();
    do begin
      @(negedge ctl.clk);
      #(SAMPLE_DELAY);
    end while (ctl.since_reset <= RELEASE_SAMPLES);
  endtask

  task automatic wait_quiet_window();
    while (ctl.since_reset <= RELEASE_SAMPLES + MLP_QUIET_CYCLES + 2) @(negedge ctl.clk);
  endtask

  task automatic read_reg(bit [11:0] addr, output bit [31:0] data);
    apb.read(addr, data);
  endtask

  task automatic write_reg(bit [11:0] addr, bit [31:0] data);
    apb.write(addr, data);
  endtask

  task automatic read_status(output bit [31:0] status);
    apb.read(REG_STATUS, status);
  endtask

  // irq bits that must be exactly the expected set, then cleared
  task automatic expect_irq(bit [31:0] expected, string what);
    bit [31:0] status;
    apb.read(REG_IRQ_STATUS, status);
    if (status != expected)
      tb_fail($sformatf("%s: IRQ_STATUS %s (0x%03h), expected %s (0x%03h)", what,
                        irq_names(status), status, irq_names(expected), expected));
    if (status != 0) apb.write(REG_IRQ_STATUS, status);
  endtask

  task automatic load_scene_image(case_data c);
    foreach (c.scene[i]) axi.write_beat(c.scene_base + 40'(32 * i), c.scene[i]);
  endtask

  task automatic write_case_regs(case_data c);
    foreach (c.reg_addr[i]) apb.write(c.reg_addr[i], c.reg_data[i]);
  endtask

  // wait for an irq status bit with IRQ_ENABLE covering it, returns IRQ_STATUS
  task automatic wait_irq(bit [31:0] mask, longint unsigned timeout, string what, output bit [31:0] status);
    longint deadline = now() + longint'(timeout);
    status = 0;
    forever begin
      while (ctl.irq !== 1'b1 && now() < deadline) @(negedge ctl.clk);
      if (now() >= deadline) begin
        tb_fail($sformatf("%s: no interrupt within %0d cycles", what, timeout));
        return;
      end
      apb.read(REG_IRQ_STATUS, status);
      if ((status & mask) != 0) return;
      // irq held up by another bit, poll from here on
      while ((status & mask) == 0 && now() < deadline) begin
        cycles(16);
        apb.read(REG_IRQ_STATUS, status);
      end
      if ((status & mask) == 0) begin
        tb_fail($sformatf("%s: IRQ_STATUS %s after %0d cycles", what, irq_names(status), timeout));
        return;
      end
      return;
    end
  endtask

  // scene load through CTRL, expected to end cleanly unless told otherwise
  task automatic scene_load(longint unsigned timeout = 400_000, bit expect_valid = 1);
    bit [31:0] status, irq;
    apb.write(REG_IRQ_ENABLE, irq_bit(IRQ_SCENE_DONE) | irq_bit(IRQ_FRAME_DONE));
    apb.write(REG_CTRL, 32'h2);
    wait_irq(irq_bit(IRQ_SCENE_DONE), timeout, "scene load", irq);
    apb.read(REG_STATUS, status);
    if (status[STATUS_SCENE_VALID] != expect_valid)
      tb_fail($sformatf("scene load: SCENE_VALID %0b, expected %0b (STATUS 0x%02h)",
                        status[STATUS_SCENE_VALID], expect_valid, status));
    if (status[STATUS_SCENE_LOADING] || status[STATUS_LOAD_PENDING])
      tb_fail($sformatf("scene load: STATUS 0x%02h after SCENE_DONE", status));
    if (expect_valid) expect_irq(irq_bit(IRQ_SCENE_DONE), "scene load");
  endtask

  task automatic prepare(case_data c);
    load_scene_image(c);
    write_case_regs(c);
    scene_load();
  endtask

  // from here on a write outside the case's surfaces, or a beat written twice in one frame, fails
  function automatic void guard_surfaces(case_data c);
    axi.guard_off();
    axi.guard_window(c.rgba_base, longint'(c.rgba_beats) * 32);
    axi.guard_window(c.depth_base, longint'(c.depth_beats) * 32);
    if (c.hint_write) axi.guard_window(c.hint_base, longint'(c.tiles()) * 32);
  endfunction

  // the only hint surfaces the frame may touch
  function automatic void hint_windows(case_data c);
    axi.hint_windows_off();
    if (c.hint_write) axi.hint_write_window(c.hint_base, longint'(c.tiles()) * 32);
    if (c.hint_read) axi.hint_read_window(c.prev_hint_base, longint'(c.tiles()) * 32);
  endfunction

  // the hint surface read is kept, it holds the previous frame's hints
  function automatic void clear_surfaces(case_data c);
    axi.clear_range(c.rgba_base, longint'(c.rgba_beats) * 32);
    axi.clear_range(c.depth_base, longint'(c.depth_beats) * 32);
    if (c.hint_write) axi.clear_range(c.hint_base, longint'(c.tiles()) * 32);
    axi.clear_write_log();
  endfunction

  // a case's own read surface, for a frame that does not follow one of the test's
  function automatic void load_prev_hints(case_data c);
    foreach (c.prev_hint[n]) axi.write_beat(c.prev_hint_base + 40'(32 * n), c.prev_hint[n]);
  endfunction

  task automatic start_frame();
    clear_stats();
    apb.write(REG_CTRL, 32'h1);
    frame_start_cycle = apb.done_cycle;
    w_ready_at_start = axi.w_ready_cycles;
    live_at_start = axi.live_cycles;
  endtask

  function automatic void clear_stats();
    mlp.clear_stats();
  endfunction

  task automatic read_perf();
    bit [31:0] early, hinted, skipped;
    foreach (PERF_NAMES[i]) begin
      bit [31:0] value;
      apb.read(REG_PERF_CYCLES + 12'(4 * i), value);
      perf[PERF_NAMES[i]] = value;
    end
    apb.read(REG_PERF_BINS_EARLY, early);
    perf["bins_early"] = early;
    apb.read(REG_PERF_HINTED, hinted);
    perf["hinted"] = hinted;
    apb.read(REG_PERF_HINT_SKIPPED, skipped);
    perf["hint_skipped"] = skipped;
    foreach (HEAD_COUNT_NAMES[i]) begin
      bit [31:0] value;
      apb.read(REG_PERF_PROPOSAL + 12'(4 * i), value);
      perf[HEAD_COUNT_NAMES[i]] = value;
    end
  endtask

  // wait for FRAME_DONE and an idle engine, then check the counters and the interrupt
  task automatic wait_frame(case_data c, longint unsigned timeout, bit [31:0] extra_irq, string what);
    bit [31:0] irq, status;
    wait_irq(irq_bit(IRQ_FRAME_DONE), timeout, what, irq);
    frame_done_cycle = now();
    w_ready_at_done = axi.w_ready_cycles;
    live_at_done = axi.live_cycles;
    if (axi.writes_out != 0)
      tb_fail($sformatf("%s: FRAME_DONE with %0d write responses outstanding", what, axi.writes_out));
    if (axi.reads_outstanding(AXI_ID_HINT) != 0)
      tb_fail($sformatf("%s: FRAME_DONE with %0d hint reads outstanding", what, axi.reads_outstanding(AXI_ID_HINT)));
    apb.read(REG_STATUS, status);
    if (status[STATUS_FRAME_BUSY]) tb_fail($sformatf("%s: FRAME_BUSY set after FRAME_DONE", what));
    expect_irq(irq_bit(IRQ_FRAME_DONE) | extra_irq, what);
    // squashed samples of terminated rays may still drain, so the counters are read once idle
    check_idle_after(what);
    read_perf();
    if (c != null) check_counts(c, what);
    check_perf_hold(what);
  endtask

  // counters against the model and against each other, once the engine is idle
  function automatic void check_counts(case_data c, string what);
    // check_counts runs only on frames started with the engine idle, which makes segments exact
    string exact[4] = '{"rays", "composited", "terminated", "segments"};
    string needed[7] = '{"rays", "composited", "terminated", "segments", "occupied", "hits", "term_last"};
    foreach (needed[i])
      if (!c.counts.exists(needed[i])) begin
        tb_fail($sformatf("%s: counts.txt has no %s", what, needed[i]));
        return;
      end
    foreach (exact[i])
      if (perf[exact[i]] != 32'(c.counts[exact[i]]))
        tb_fail($sformatf("%s: PERF %s %0d, model %0d", what, exact[i], perf[exact[i]], c.counts[exact[i]]));

    // every emitted sample is composited or squashed exactly once
    if (perf["emitted"] != perf["composited"] + perf["squashed"])
      tb_fail($sformatf("%s: PERF emitted %0d, composited %0d plus squashed %0d", what, perf["emitted"],
                        perf["composited"], perf["squashed"]));
    if (perf["emitted"] > 32'(c.counts["occupied"]))
      tb_fail($sformatf("%s: PERF emitted %0d above the %0d occupied grid points of the model", what,
                        perf["emitted"], c.counts["occupied"]));
    if (c.counts["terminated"] == 0 && perf["squashed"] != 0)
      tb_fail($sformatf("%s: %0d samples squashed in a frame where no ray terminates", what, perf["squashed"]));
    if (perf["term_last"] > perf["terminated"])
      tb_fail($sformatf("%s: PERF term_last %0d above terminated %0d", what, perf["term_last"], perf["terminated"]));

    // hint counters, zero in the cases whose frames read no hints
    foreach (HINT_COUNT_NAMES[i]) begin
      longint unsigned expected = c.counts.exists(HINT_COUNT_NAMES[i]) ? c.counts[HINT_COUNT_NAMES[i]] : 0;
      if (perf[HINT_COUNT_NAMES[i]] != 32'(expected))
        tb_fail($sformatf("%s: PERF %s %0d, model %0d", what, HINT_COUNT_NAMES[i], perf[HINT_COUNT_NAMES[i]],
                          expected));
    end

    // issue path from the marcher to the MLP
    if (perf["issued"] != 32'(mlp.handshakes))
      tb_fail($sformatf("%s: PERF issued %0d, MLP handshakes seen %0d", what, perf["issued"], mlp.handshakes));
    check_heads(what, proposal_on(c));
    // proposal samples are never squashed, main samples are issued at least as often as composited
    if (c.counts.exists("proposal") && perf["proposal"] != 32'(c.counts["proposal"]))
      tb_fail($sformatf("%s: PERF proposal %0d, model %0d", what, perf["proposal"], c.counts["proposal"]));
    if (c.counts.exists("main") && perf["main"] < 32'(c.counts["main"]))
      tb_fail($sformatf("%s: PERF main %0d below the %0d main samples the model composites", what, perf["main"],
                        c.counts["main"]));
    if (perf["mlp_stall"] != 32'(mlp.stall_cycles))
      tb_fail($sformatf("%s: PERF mlp_stall %0d, stalled cycles seen %0d", what, perf["mlp_stall"], mlp.stall_cycles));
    if (perf["enc_issue"] > perf["emitted"] || perf["issued"] > perf["enc_issue"] || perf["composited"] > perf["issued"])
      tb_fail($sformatf("%s: PERF emitted %0d, enc_issue %0d, issued %0d, composited %0d out of order", what,
                        perf["emitted"], perf["enc_issue"], perf["issued"], perf["composited"]));
    if (perf["enc_window"] < perf["enc_issue"])
      tb_fail($sformatf("%s: PERF enc_window %0d below enc_issue %0d", what, perf["enc_window"], perf["enc_issue"]));
    if (perf["cycles"] > 32'(frame_done_cycle - frame_start_cycle))
      tb_fail($sformatf("%s: PERF cycles %0d, frame took at most %0d", what, perf["cycles"],
                        frame_done_cycle - frame_start_cycle));

    // slots
    if (perf["slots_peak"] > NUM_SLOTS || (c.counts["rays"] > 0 && perf["slots_peak"] == 0 && c.counts["hits"] > 0))
      tb_fail($sformatf("%s: PERF slots_peak %0d", what, perf["slots_peak"]));
    if (longint'(perf["slot_cycles"]) > longint'(perf["slots_peak"]) * (now() - frame_start_cycle))
      tb_fail($sformatf("%s: PERF slot_cycles %0d above the peak %0d over %0d cycles", what, perf["slot_cycles"],
                        perf["slots_peak"], now() - frame_start_cycle));

    check_bins(what, NUM_BINS);
  endfunction

  // Every emitted sample passed through one closed bin, and a bin that closes by age or early
  // holds at least one sample and at most the peak. Early closes come at most one a cycle. An
  // aged bin stayed open for the age limit, and at most open_bins bins are open at once, so the
  // age closes are bounded by the cycles since the start.
  function automatic void check_bins(string what, int unsigned open_bins);
    longint unsigned partial = longint'(perf["bins_aged"]) + perf["bins_early"];
    longint unsigned emitted = perf["emitted"];
    longint unsigned closed  = longint'(perf["bins_full"]) + partial;
    longint unsigned lowest  = longint'(perf["bins_full"]) * BIN_DEPTH + partial;
    longint unsigned highest = longint'(perf["bins_full"]) * BIN_DEPTH + partial * perf["bin_peak"];
    longint unsigned span    = now() - frame_start_cycle;
    if (perf["bin_peak"] > BIN_DEPTH || (partial > 0) != (perf["bin_peak"] > 0))
      tb_fail($sformatf("%s: PERF bin_peak %0d with %0d bins closed by age and %0d early", what, perf["bin_peak"],
                        perf["bins_aged"], perf["bins_early"]));
    if (emitted < lowest || emitted > highest || (emitted > 0 && closed == 0))
      tb_fail($sformatf("%s: PERF emitted %0d outside the %0d to %0d samples of %0d full, %0d aged and %0d early bins (peak %0d)",
                        what, emitted, lowest, highest, perf["bins_full"], perf["bins_aged"], perf["bins_early"],
                        perf["bin_peak"]));
    if (perf["bins_early"] > span)
      tb_fail($sformatf("%s: PERF bins_early %0d in %0d cycles, at most one a cycle", what, perf["bins_early"], span));
    if (longint'(perf["bins_aged"]) * (AGE_LIMIT - 1) > longint'(open_bins) * span)
      tb_fail($sformatf("%s: PERF bins_aged %0d, more than %0d open bins can age in %0d cycles at an age limit of %0d",
                        what, perf["bins_aged"], open_bins, span, AGE_LIMIT));
  endfunction

  function automatic bit proposal_on(case_data c);
    bit [31:0] contact = c.reg_value(REG_CONTACT, 32'h7);
    return contact[CONTACT_PROPOSAL_BIT];
  endfunction

  // requests of each head as the MLP saw them, against PERF_PROPOSAL, PERF_MAIN and PERF_ISSUED
  function automatic void check_heads(string what, bit proposal);
    if (perf["proposal"] != 32'(mlp.proposal_handshakes) || perf["main"] != 32'(mlp.main_handshakes))
      tb_fail($sformatf("%s: PERF proposal %0d main %0d, MLP handshakes seen with head 1 %0d and head 0 %0d", what,
                        perf["proposal"], perf["main"], mlp.proposal_handshakes, mlp.main_handshakes));
    if (perf["proposal"] + perf["main"] != perf["issued"])
      tb_fail($sformatf("%s: PERF proposal %0d plus main %0d, issued %0d", what, perf["proposal"], perf["main"],
                        perf["issued"]));
    if (!proposal && perf["proposal"] != 0)
      tb_fail($sformatf("%s: PERF proposal %0d in a frame without the proposal pass", what, perf["proposal"]));
  endfunction

  // every slot, marcher thread and MLP tag is released after frame done; a load
  // only starts from an idle engine, so a running load also shows that
  task automatic check_idle_after(string what);
    bit [31:0] status;
    longint deadline = now() + 20000;
    do begin
      apb.read(REG_STATUS, status);
      if (status[STATUS_ENGINE_IDLE] || status[STATUS_SCENE_LOADING]) return;
    end while (now() < deadline);
    tb_fail($sformatf("%s: engine not idle 20000 cycles after the frame, STATUS 0x%02h", what, status));
  endtask

  // counters hold their values once the engine is idle
  task automatic check_perf_hold(string what);
    bit [31:0] held[string];
    held = perf;
    cycles(20);
    read_perf();
    foreach (held[name])
      if (perf[name] != held[name])
        tb_fail($sformatf("%s: PERF %s moved from %0d to %0d after the frame", what, name, held[name], perf[name]));
  endtask

  // one whole frame compared with the model
  task automatic render(case_data c, string what, longint unsigned timeout = 0, bit [31:0] extra_irq = 0);
    if (timeout == 0) timeout = frame_timeout(c);
    apb.write(REG_IRQ_ENABLE, irq_bit(IRQ_SCENE_DONE) | irq_bit(IRQ_FRAME_DONE));
    clear_surfaces(c);
    hint_windows(c);
    start_frame();
    wait_frame(c, timeout, extra_irq, what);
    void'(sb.compare(c, what));
    report_frame(what);
    apb.read_expect(REG_STATUS, 32'hC, '1, {what, ": STATUS after the frame"});
  endtask

  function automatic longint unsigned frame_timeout(case_data c);
    longint unsigned samples = c.counts.exists("occupied") ? c.counts["occupied"] : 0;
    return 20_000 + 8 * samples + (2_000 + axi.r_lat_max + axi.b_lat_max) * c.tiles();
  endfunction

  function automatic void report_frame(string what);
    $display("%s: %0d cycles, PERF cycles %0d rays %0d emitted %0d issued %0d composited %0d squashed %0d enc %0d/%0d stall %0d, MLP max outstanding %0d, AXI max %0d reads %0d writes",
             what, frame_done_cycle - frame_start_cycle, perf["cycles"], perf["rays"], perf["emitted"],
             perf["issued"], perf["composited"], perf["squashed"], perf["enc_issue"],
             perf["enc_window"], perf["mlp_stall"], mlp.max_outstanding, axi.max_reads_out,
             axi.max_writes_out);
    $display("%s: PERF segments %0d slot_cycles %0d slots_peak %0d bins_full %0d bins_aged %0d bins_early %0d bin_peak %0d terminated %0d term_last %0d proposal %0d main %0d",
             what, perf["segments"], perf["slot_cycles"], perf["slots_peak"], perf["bins_full"],
             perf["bins_aged"], perf["bins_early"], perf["bin_peak"], perf["terminated"], perf["term_last"],
             perf["proposal"], perf["main"]);
  endfunction

  // encoder cause and marcher lane counters, read once the engine is idle
  task automatic read_cause_perf();
    foreach (ENC_CAUSE_NAMES[i]) begin
      bit [31:0] value;
      apb.read(REG_PERF_ENC_KILL + 12'(4 * i), value);
      perf[ENC_CAUSE_NAMES[i]] = value;
    end
    for (int lane = 0; lane < NUM_LANES; lane++)
      foreach (LANE_FIELD_NAMES[i]) begin
        bit [31:0] value;
        apb.read(REG_PERF_LANE_BASE + 12'(PERF_LANE_STRIDE * lane + 4 * i), value);
        perf[$sformatf("lane%0d_%s", lane, LANE_FIELD_NAMES[i])] = value;
      end
  endtask

  // one encoder cause a cycle over the encoder window, one lane state a cycle while busy
  function automatic void check_cause_perf(string what);
    longint unsigned causes = perf["enc_issue"];
    longint unsigned points = 0;
    foreach (ENC_CAUSE_NAMES[i]) causes += perf[ENC_CAUSE_NAMES[i]];
    if (causes != perf["enc_window"])
      tb_fail($sformatf("%s: PERF enc_issue %0d kill %0d held %0d gap %0d open %0d empty %0d sum to %0d, enc_window %0d",
                        what, perf["enc_issue"], perf["enc_kill"], perf["enc_held"], perf["enc_gap"],
                        perf["enc_open"], perf["enc_empty"], causes, perf["enc_window"]));
    if (perf["enc_kill"] > perf["squashed"])
      tb_fail($sformatf("%s: PERF enc_kill %0d above squashed %0d", what, perf["enc_kill"], perf["squashed"]));

    for (int lane = 0; lane < NUM_LANES; lane++) begin
      string name = $sformatf("lane%0d", lane);
      longint unsigned states = 0;
      longint unsigned steps = longint'(perf[{name, "_points"}]) + perf[{name, "_skips"}];
      for (int i = 0; i < LANE_STATES; i++) states += perf[{name, "_", LANE_FIELD_NAMES[i]}];
      if (states != perf["cycles"])
        tb_fail($sformatf("%s: PERF %s issue %0d credit %0d no_eligible %0d no_thread %0d sum to %0d, cycles %0d",
                          what, name, perf[{name, "_issue"}], perf[{name, "_credit"}],
                          perf[{name, "_no_eligible"}], perf[{name, "_no_thread"}], states, perf["cycles"]));
      // an issue cycle examines a point or takes a skip
      if (perf[{name, "_issue"}] > steps || (steps > 0) != (perf[{name, "_issue"}] > 0))
        tb_fail($sformatf("%s: PERF %s issue %0d cycles for %0d points and %0d skips", what, name,
                          perf[{name, "_issue"}], perf[{name, "_points"}], perf[{name, "_skips"}]));
      points += perf[{name, "_points"}];
    end
    // every emitted sample is a grid point that a lane examined
    if (points < perf["emitted"])
      tb_fail($sformatf("%s: %0d grid points examined by the lanes, %0d samples emitted", what, points,
                        perf["emitted"]));
  endfunction

  function automatic void report_cause_perf(string what);
    $display("%s: PERF enc_window %0d issue %0d kill %0d held %0d gap %0d open %0d empty %0d", what,
             perf["enc_window"], perf["enc_issue"], perf["enc_kill"], perf["enc_held"], perf["enc_gap"],
             perf["enc_open"], perf["enc_empty"]);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      string name = $sformatf("lane%0d", lane);
      $display("%s: PERF %s issue %0d credit %0d no_eligible %0d no_thread %0d points %0d skips %0d", what, name,
               perf[{name, "_issue"}], perf[{name, "_credit"}], perf[{name, "_no_eligible"}],
               perf[{name, "_no_thread"}], perf[{name, "_points"}], perf[{name, "_skips"}]);
    end
  endfunction

  // Read PERF_ENC_WINDOW, then PERF_ENC_ISSUE, every ENC_WINDOW_CYCLES until the
  // interrupt and print each window's issues per cycle. PERF_ENC_WINDOW grows
  // only at an issue, so the windows that lie wholly inside the encoder window
  // are those after the first and before the last in which it grew. The reads
  // run in the thread that waits for FRAME_DONE, so no other APB access
  // overlaps them.
  task automatic sample_enc_windows(string what, output real lowest, output real highest,
                                    output int unsigned full_windows);
    longint next = frame_start_cycle + ENC_WINDOW_CYCLES;
    longint last_cycle = frame_start_cycle;
    bit [31:0] last_issue = 0, last_window = 0;
    real fractions[$];
    int first_grown = -1, last_grown = -1;
    lowest = 0.0;
    highest = 0.0;
    full_windows = 0;
    while (ctl.irq !== 1'b1) begin
      if (now() >= next) begin
        bit [31:0] window, issue;
        longint cycle;
        real fraction;
        apb.read(REG_PERF_ENC_WINDOW, window);
        apb.read(REG_PERF_ENC_ISSUE, issue);
        cycle = apb.done_cycle;
        fraction = real'(issue - last_issue) / real'(cycle - last_cycle);
        $display("%s: window %0d, cycles %0d to %0d, %0d issues, PERF_ENC_WINDOW grew by %0d, issue fraction %0.3f",
                 what, fractions.size(), last_cycle - frame_start_cycle, cycle - frame_start_cycle,
                 issue - last_issue, window - last_window, fraction);
        if (window != last_window) begin
          if (first_grown < 0) first_grown = fractions.size();
          last_grown = fractions.size();
        end
        fractions.push_back(fraction);
        last_issue = issue;
        last_window = window;
        last_cycle = cycle;
        next += ENC_WINDOW_CYCLES;
      end
      @(negedge ctl.clk);
    end
    for (int i = first_grown + 1; first_grown >= 0 && i < last_grown; i++) begin
      if (full_windows == 0 || fractions[i] < lowest) lowest = fractions[i];
      if (full_windows == 0 || fractions[i] > highest) highest = fractions[i];
      full_windows++;
    end
  endtask

  // rays over the cycles from the start write to the last tile's color write address
  function automatic real ray_path_rate(case_data c);
    longint last = 0;
    foreach (axi.write_log[i])
      if (axi.write_log[i].len == 63 && axi.write_log[i].cycle > last) last = axi.write_log[i].cycle;
    if (axi.write_log.size() < 2 || last <= frame_start_cycle) return 0.0;
    return real'(c.tiles() * TILE_PIXELS) / real'(last - frame_start_cycle);
  endfunction

  // pixels a cycle that the memory's write ready allowed over the last frame, at 80 beats a tile
  // or 81 with hints
  function automatic real write_bound_rate(int unsigned tile_beats = RGBA_TILE_BEATS + DEPTH_TILE_BEATS);
    if (live_at_done <= live_at_start) return 0.0;
    return real'(TILE_PIXELS) / real'(tile_beats) *
           real'(w_ready_at_done - w_ready_at_start) / real'(live_at_done - live_at_start);
  endfunction

  function automatic void metric(string name, real value);
    $display("METRIC %s %0.4f", name, value);
  endfunction

  function automatic real ratio(bit [31:0] num, bit [31:0] den);
    if (den == 0) return 0.0;
    return real'(num) / real'(den);
  endfunction

endclass
