// descriptor ring and surfaces of the queued frames
localparam bit [39:0] RING_BASE = 40'h3A_1234_5600;
localparam int unsigned RING_SIZE = 7;
localparam bit [39:0] QUEUE_SURFACES = 40'h20_0000_0000;
localparam bit [39:0] SURFACE_STRIDE = 40'h00_0100_0000;
localparam bit [39:0] SCENE_B_BASE = 40'h05_0040_0000;
localparam bit [39:0] SCENE_C_BASE = 40'h06_0080_0000;

// bits of a shadowed descriptor word that the register keeps and the descriptor version reads
function automatic bit [31:0] desc_word_mask(int unsigned word, bit [2:0] version = DESC_VERSION_BASE);
  if (word == 10 || word == 12) return 32'hFFFF_FFFF;
  if (word == 11 || word == 13) return 32'h0000_00FF;
  if (word == 16 || word == 35 || word == 37) return 32'h0000_FFFF;
  if (word == 17 || word == 33 || word == 36 || word == 38) return 32'hFFFF_FFFF;
  if (word >= 18 && word <= 32) return 32'h00FF_FFFF;
  if (word == 34) return 32'h00FF_FFFF;
  if (word == 39) return (version >= DESC_VERSION_PROPOSAL) ? 32'hFFFF_007F : 32'h0000_000F;
  if (word >= 40 && word <= 42) return 32'hFFFF_FFFF;
  if (word >= 48 && word <= 63) return (version >= DESC_VERSION_INT8) ? 32'hFFFF_8FFF : 32'h0001_0FFF;
  if (version >= DESC_VERSION_HINT) return desc_hint_mask(word);
  return 32'h0;
endfunction

// hint words, read from descriptor version 3 on
function automatic bit [31:0] desc_hint_mask(int unsigned word);
  if (word == 5) return 32'h007F_0773;
  if (word == 6) return 32'h00FF_FFFF;
  if (word == 7) return 32'h003F_FFFF;
  if (word == 14 || word == 43) return 32'hFFFF_FFFF;
  if (word == 15 || word == 47) return 32'h0000_00FF;
  return 32'h0;
endfunction

// foveation words, read from descriptor version 1 on
function automatic bit [31:0] desc_fov_mask(int unsigned word);
  if (word == 44) return 32'h0000_0001;
  if (word == 45 || word == 46) return 32'hFFFF_FFFF;
  return 32'h0;
endfunction

function automatic bit desc_shadow_word(int unsigned word, bit [2:0] version = DESC_VERSION_BASE);
  if (version >= DESC_VERSION_HINT && desc_hint_mask(word) != 0) return 1;
  return (word >= 10 && word <= 13) || (word >= 16 && word <= 42) || word >= 48;
endfunction

function automatic string irq_text(bit [31:0] bits);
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

class queued_frame;
  case_data    c;
  string       name;
  int unsigned entry;
  bit [39:0]   rgba_base;
  bit [39:0]   depth_base;
  bit          load;
  bit [39:0]   scene_base;
  bit          junk;
  bit          from_regs;
  // descriptor version of the ring (DQ_CTRL.FORMAT), and the LATE_GAZE flag from version 1 on
  bit [2:0]    format;
  bit          late_gaze;
  bit [31:0]   words[64];
endclass

class ftb_queue_tests extends ftb_tests;

  int unsigned surfaces_used;
  queued_frame frames[$];
  int unsigned ring_size = RING_SIZE;

  // what the queue watcher saw
  bit [31:0]   irq_seen;
  int unsigned irq_count[NUM_IRQ];
  longint      irq_cycle[NUM_IRQ][$];
  longint      starts[$];
  bit [31:0]   perf_prev;
  bit          perf_armed;
  bit [31:0]   status_last;
  bit [31:0]   cons_last;

  function new(ftb_env env);
    super.new(env);
  endfunction

  task automatic dispatch(string name, output bit known);
    known = 1;
    case (name)
      "queue_frames":     test_queue_frames();
      "queue_scene_load": test_queue_scene_load();
      "queue_malformed":  test_queue_malformed();
      "queue_err_fetch":  test_queue_err_fetch();
      "queue_err_load":   test_queue_err_load();
      "queue_busy":       test_queue_busy();
      "queue_reset":      test_queue_reset();
      "queue_ring_ends":  test_queue_ring_ends();
      "queue_drop_bad":   test_queue_drop_bad();
      "queue_stop_race":  test_queue_stop_race();
      "queue_both_faults": test_queue_both_faults();
      "queue_after_reg_frame": test_queue_after_reg_frame();
      "queue_load_waits": test_queue_load_waits();
      "start_at_frame_end": test_start_at_frame_end();
      "halt_disable_race": test_halt_disable_race();
      "start_at_load_end": test_start_at_load_end();
      "ring_write_at_frame_end": test_ring_write_at_frame_end();
      "irq_clear_race":   test_irq_clear_race();
      "resp_codes":       test_resp_codes();
      default: known = 0;
    endcase
  endtask

  // descriptors

  function automatic bit [39:0] entry_addr(int unsigned entry);
    return RING_BASE + 40'(DESC_BYTES * entry);
  endfunction

  function automatic int unsigned next_entry(int unsigned entry, int unsigned steps = 1);
    return (entry + steps) % (ring_size + 1);
  endfunction

  function automatic void reset_window(ref bit [31:0] words[64]);
    int unsigned level_res[16] = '{16, 22, 30, 42, 58, 80, 111, 153, 212, 294, 406, 561, 776, 1072, 1482, 2048};
    words[16] = 32'h0000_0101;
    words[17] = 0;
    words[18] = 0;
    words[19] = 0;
    for (int i = 0; i < 12; i++) words[20 + i] = (i % 4 == i / 4) ? 32'h0040_0000 : 32'h0;
    words[32] = 32'h0000_0800;
    words[33] = 32'h4422_8842;
    words[34] = 32'h0000_0347;
    words[35] = 32'h0000_0800;
    words[36] = 0;
    words[37] = 0;
    words[38] = 32'h1111_2222;
    words[39] = 32'h0000_0002;
    words[40] = 32'h0000_0001;
    words[41] = 32'h9E37_79B1;
    words[42] = 32'h3002_5795;
    for (int l = 0; l < 16; l++) words[48 + l] = 32'(level_res[l]) | ((l < 2) ? 32'h0001_0000 : 32'h0);
  endfunction

  function automatic void reset_hint_words(ref bit [31:0] words[64]);
    words[5] = 32'h0000_0010;
    words[6] = 32'h0000_8000;
    words[7] = 0;
    words[14] = 0;
    words[15] = 0;
    words[43] = 0;
    words[47] = 0;
  endfunction

  // The case's register writes as a descriptor, every ignored word and bit random. At version 0
  // the foveation words and LATE_GAZE are ignored, below version 3 the hint words and below
  // version 4 the proposal fields of CONTACT, so they stay random as well.
  function automatic void build_desc(queued_frame f);
    bit [31:0] words[64];
    foreach (words[i]) words[i] = $urandom();
    reset_window(words);
    if (f.format >= DESC_VERSION_HINT) reset_hint_words(words);
    foreach (f.c.reg_addr[i]) begin
      int unsigned word = int'(f.c.reg_addr[i]) / 4;
      if (f.c.reg_addr[i] < 12'h100 && desc_shadow_word(word, f.format)) words[word] = f.c.reg_data[i];
    end
    if (f.format) begin
      words[44] = f.c.reg_value(REG_FOV_CTRL, 0);
      words[45] = f.c.reg_value(REG_FOV_GAZE, 0);
      words[46] = f.c.reg_value(REG_FOV_RADII, 0);
    end
    words[10] = f.rgba_base[31:0];
    words[11] = {24'h0, f.rgba_base[39:32]};
    words[12] = f.depth_base[31:0];
    words[13] = {24'h0, f.depth_base[39:32]};
    if (f.junk) begin
      for (int w = 0; w < 64; w++)
        if (desc_shadow_word(w, f.format)) words[w] |= $urandom() & ~desc_word_mask(w, f.format);
      if (f.format) words[44] |= $urandom() & ~desc_fov_mask(44);
      words[1] = $urandom();
    end else begin
      words[1] = 0;
      words[1][DESC_FLAG_LATE_GAZE] = 1'($urandom());
    end
    words[1][DESC_FLAG_SCENE_LOAD] = f.load;
    if (f.format) words[1][DESC_FLAG_LATE_GAZE] = f.late_gaze;
    if (f.load) begin
      words[8] = f.scene_base[31:0];
      words[9] = {f.junk ? 24'($urandom()) : 24'h0, f.scene_base[39:32]};
    end
    f.words = words;
  endfunction

  function automatic queued_frame new_frame(case_data c, string name, bit load = 0,
                                            bit [39:0] scene_base = 0, bit junk = 0, bit [2:0] format = 0,
                                            bit late_gaze = 0);
    queued_frame f = new();
    f.c          = c;
    f.name       = name;
    f.rgba_base  = QUEUE_SURFACES + SURFACE_STRIDE * 40'(surfaces_used);
    f.depth_base = f.rgba_base + (SURFACE_STRIDE >> 1);
    f.load       = load;
    f.scene_base = scene_base;
    f.junk       = junk;
    f.format     = format;
    f.late_gaze  = late_gaze;
    surfaces_used++;
    build_desc(f);
    frames.push_back(f);
    return f;
  endfunction

  function automatic void put(queued_frame f, int unsigned entry);
    f.entry = entry;
    env.axi.write_words(entry_addr(entry), f.words);
  endfunction

  task automatic setup_ring(int unsigned first);
    env.apb.write(REG_DQ_BASE_LO, RING_BASE[31:0] | 32'hFF);
    env.apb.write(REG_DQ_BASE_HI, {24'h0, RING_BASE[39:32]});
    env.apb.write(REG_DQ_SIZE, ring_size);
    env.apb.write(REG_DQ_CONS, first);
    env.apb.write(REG_DQ_PROD, first);
    env.apb.read_expect(REG_DQ_BASE_LO, RING_BASE[31:0], '1, "DQ_BASE_LO, bits 7:0 read 0");
    env.apb.read_expect(REG_DQ_BASE_HI, {24'h0, RING_BASE[39:32]}, '1, "DQ_BASE_HI");
    env.apb.read_expect(REG_DQ_SIZE, ring_size, '1, "DQ_SIZE");
    env.apb.read_expect(REG_DQ_CONS, first, '1, "DQ_CONS");
    env.apb.read_expect(REG_DQ_PROD, first, '1, "DQ_PROD");
  endtask

  // scene of the first case loaded through CTRL, its registers written
  task automatic prepare_queue(case_data c, int unsigned first);
    env.prepare(c);
    setup_ring(first);
    env.apb.write(REG_IRQ_ENABLE, IRQ_ALL);
  endtask

  function automatic void same_scene(case_data a, case_data b);
    if (a.scene.size() != b.scene.size()) begin
      tb_fail($sformatf("test setup: cases %s and %s do not share a scene", a.dir, b.dir));
      return;
    end
    foreach (a.scene[i])
      if (a.scene[i] != b.scene[i]) begin
        tb_fail($sformatf("test setup: cases %s and %s do not share a scene", a.dir, b.dir));
        return;
      end
  endfunction

  function automatic void place_scene(case_data c, bit [39:0] base);
    foreach (c.scene[i]) env.axi.write_beat(base + 40'(32 * i), c.scene[i]);
  endfunction

  // scoreboard of one queued frame

  function automatic bit in_surface(queued_frame f, bit [39:0] addr, int len);
    if (len == 63) return addr >= f.rgba_base && addr < f.rgba_base + 40'(f.c.rgba_beats * 32);
    if (len == 15) return addr >= f.depth_base && addr < f.depth_base + 40'(f.c.depth_beats * 32);
    return 0;
  endfunction

  function automatic int unsigned bursts_of(queued_frame f);
    int unsigned count = 0;
    foreach (env.axi.write_log[i])
      if (in_surface(f, env.axi.write_log[i].addr, env.axi.write_log[i].len)) count++;
    return count;
  endfunction

  function automatic longint last_b_of(queued_frame f);
    longint last = -1;
    foreach (env.axi.b_log[i])
      if ((env.axi.b_log[i].addr >= f.rgba_base && env.axi.b_log[i].addr < f.rgba_base + 40'(f.c.rgba_beats * 32)) ||
          (env.axi.b_log[i].addr >= f.depth_base && env.axi.b_log[i].addr < f.depth_base + 40'(f.c.depth_beats * 32)))
        if (env.axi.b_log[i].cycle > last) last = env.axi.b_log[i].cycle;
    return last;
  endfunction

  function automatic longint first_aw_of(queued_frame f);
    longint first = -1;
    foreach (env.axi.write_log[i])
      if (in_surface(f, env.axi.write_log[i].addr, env.axi.write_log[i].len))
        if (first < 0 || env.axi.write_log[i].cycle < first) first = env.axi.write_log[i].cycle;
    return first;
  endfunction

  function automatic string frame_label(queued_frame f);
    if (f.from_regs) return f.name;
    return $sformatf("%s at entry %0d", f.name, f.entry);
  endfunction

  function automatic bit check_frame(queued_frame f, string what);
    int unsigned bad = 0, unwritten = 0, rewritten = 0, reported = 0;
    int unsigned bursts = bursts_of(f);
    for (int unsigned i = 0; i < f.c.rgba_beats; i++) begin
      bit [34:0] key = 35'((f.rgba_base + 40'(32 * i)) >> 5);
      if (!env.axi.beat_writes.exists(key)) begin
        unwritten++;
        continue;
      end
      if (env.axi.beat_writes[key] != 1) rewritten++;
      if (env.axi.mem[key] != f.c.exp_rgba[i]) begin
        bad++;
        env.sb.describe_color(f.c, i, f.c.exp_rgba[i], env.axi.mem[key], reported);
      end
    end
    for (int unsigned i = 0; i < f.c.depth_beats; i++) begin
      bit [34:0] key = 35'((f.depth_base + 40'(32 * i)) >> 5);
      if (!env.axi.beat_writes.exists(key)) begin
        unwritten++;
        continue;
      end
      if (env.axi.beat_writes[key] != 1) rewritten++;
      if (env.axi.mem[key] != f.c.exp_depth[i]) begin
        bad++;
        env.sb.describe_depth(f.c, i, f.c.exp_depth[i], env.axi.mem[key], reported);
      end
    end
    if (bad || unwritten || rewritten || bursts != 2 * f.c.tiles()) begin
      tb_fail($sformatf("%s, %s: %0d beats differ from the model, %0d unwritten, %0d written twice, %0d bursts for %0d tiles",
                        what, frame_label(f), bad, unwritten, rewritten, bursts, f.c.tiles()));
      return 0;
    end
    $display("%s, %s: surfaces match the model (%0d tiles)", what, frame_label(f), f.c.tiles());
    return 1;
  endfunction

  function automatic void check_not_started(queued_frame f, string what);
    int unsigned bursts = bursts_of(f);
    if (bursts != 0) tb_fail($sformatf("%s: %s at entry %0d wrote %0d bursts, it must not start", what, f.name, f.entry, bursts));
  endfunction

  // every write burst of the test belongs to one of its frames
  function automatic void check_no_stray(string what);
    int unsigned stray = 0;
    foreach (env.axi.write_log[i]) begin
      bit owned = 0;
      foreach (frames[k]) if (in_surface(frames[k], env.axi.write_log[i].addr, env.axi.write_log[i].len)) owned = 1;
      if (!owned) begin
        stray++;
        if (stray <= 4) $display("  write burst at %s len %0d outside every queued surface",
                                 hex40(env.axi.write_log[i].addr), env.axi.write_log[i].len);
      end
    end
    if (stray != 0) tb_fail($sformatf("%s: %0d write bursts outside the queued surfaces", what, stray));
  endfunction

  function automatic int unsigned fetches_of(int unsigned entry);
    int unsigned count = 0;
    foreach (env.axi.read_log[i])
      if (env.axi.read_log[i].id == AXI_ID_DESC && env.axi.read_log[i].addr == entry_addr(entry)) count++;
    return count;
  endfunction

  function automatic int unsigned desc_reads();
    int unsigned count = 0;
    foreach (env.axi.read_log[i]) if (env.axi.read_log[i].id == AXI_ID_DESC) count++;
    return count;
  endfunction

  // queue watcher, polling IRQ_STATUS (clearing what it sees), PERF_CYCLES, DQ_CONS and STATUS

  task automatic watch_begin();
    bit [31:0] value;
    irq_seen = 0;
    foreach (irq_count[i]) begin
      irq_count[i] = 0;
      irq_cycle[i].delete();
    end
    starts.delete();
    env.apb.read(REG_PERF_CYCLES, value);
    perf_prev  = value;
    perf_armed = (value == 0);
  endtask

  task automatic watch_step();
    bit [31:0] irq, perf;
    if (fail_count > 40) begin
      $display("queue watcher: too many failures, ending the test");
      env.finish();
    end
    env.apb.read(REG_IRQ_STATUS, irq);
    if (irq != 0) begin
      longint seen_at = env.apb.done_cycle;
      env.apb.write(REG_IRQ_STATUS, irq);
      irq_seen |= irq;
      for (int i = 0; i < NUM_IRQ; i++)
        if (irq[i]) begin
          irq_count[i]++;
          irq_cycle[i].push_back(seen_at);
        end
    end
    // a frame start clears the counter, which then counts its busy cycles
    env.apb.read(REG_PERF_CYCLES, perf);
    if (perf < perf_prev) perf_armed = 1;
    if (perf > 0 && perf_armed) begin
      starts.push_back(env.apb.done_cycle - longint'(perf));
      perf_armed = 0;
    end
    perf_prev = perf;
    env.apb.read(REG_DQ_CONS, cons_last);
    env.apb.read(REG_STATUS, status_last);
  endtask

  // until DQ_CONS reaches cons, the irq bits in need have been seen and the halt state is as expected
  task automatic watch(int unsigned cons, bit [31:0] need, bit halt, longint unsigned timeout, string what);
    longint deadline = env.now() + longint'(timeout);
    forever begin
      watch_step();
      if (cons_last == cons && (irq_seen & need) == need && status_last[STATUS_QUEUE_HALTED] == halt) break;
      if (!halt && status_last[STATUS_QUEUE_HALTED]) begin
        tb_fail($sformatf("%s: queue halted at DQ_CONS %0d, IRQ %s", what, cons_last, irq_text(irq_seen)));
        break;
      end
      if (env.now() >= deadline) begin
        tb_fail($sformatf("%s: after %0d cycles DQ_CONS %0d (expected %0d), STATUS 0x%02h, IRQ seen %s, needed %s",
                          what, timeout, cons_last, cons, status_last, irq_text(irq_seen), irq_text(need)));
        break;
      end
    end
  endtask

  // a little longer, to see that nothing else happens, then every irq bit seen is as expected
  task automatic settle(int unsigned idle_cycles, bit [31:0] expected, string what);
    longint stop_at = env.now() + longint'(idle_cycles);
    while (env.now() < stop_at) watch_step();
    if (irq_seen != expected)
      tb_fail($sformatf("%s: IRQ seen %s, expected %s", what, irq_text(irq_seen), irq_text(expected)));
  endtask

  function automatic void expect_count(irq_bit_e which, int unsigned count, string what);
    if (irq_count[which] != count)
      tb_fail($sformatf("%s: %s seen %0d times, expected %0d", what, irq_text(irq_bit(which)), irq_count[which], count));
  endfunction

  function automatic longint unsigned queue_timeout(int unsigned first, int unsigned count, int unsigned loads = 0);
    longint unsigned total = 20_000 + 200_000 * loads;
    for (int unsigned k = first; k < first + count && k < frames.size(); k++) total += env.frame_timeout(frames[k].c);
    return total;
  endfunction

  task automatic expect_status(bit [31:0] expected, bit [31:0] mask, string what);
    env.apb.read_expect(REG_STATUS, expected, mask, what);
  endtask

  // counters of the last frame, which depend on the registers and the scene only
  task automatic check_last_counts(queued_frame f, string what);
    bit [31:0] rays, composited;
    env.apb.read(REG_PERF_RAYS, rays);
    env.apb.read(REG_PERF_COMPOSITED, composited);
    if (rays != 32'(f.c.counts["rays"]) || composited != 32'(f.c.counts["composited"]))
      tb_fail($sformatf("%s: PERF rays %0d composited %0d, model %0d and %0d for %s", what, rays, composited,
                        f.c.counts["rays"], f.c.counts["composited"], f.name));
  endtask

  task automatic wait_engine_idle(string what);
    bit [31:0] status;
    longint deadline = env.now() + 5000;
    do env.apb.read(REG_STATUS, status);
    while (!status[STATUS_ENGINE_IDLE] && env.now() < deadline);
    if (!status[STATUS_ENGINE_IDLE]) tb_fail($sformatf("%s: engine not idle, STATUS 0x%02h", what, status));
  endtask

  // ENABLE 0 clears QUEUE_HALTED
  task automatic disable_queue(string what);
    bit [31:0] status;
    env.apb.write(REG_DQ_CTRL, 0);
    env.apb.read(REG_STATUS, status);
    if (status[STATUS_QUEUE_HALTED] || status[STATUS_QUEUE_RUNNING])
      tb_fail($sformatf("%s: STATUS 0x%02h after DQ_CTRL.ENABLE = 0", what, status));
  endtask

  task automatic check_halt(int unsigned entry, string what);
    bit [31:0] status;
    env.apb.read_expect(REG_DQ_CONS, entry, '1, {what, ": DQ_CONS at the halt"});
    env.apb.read(REG_STATUS, status);
    if (!status[STATUS_QUEUE_HALTED] || status[STATUS_QUEUE_RUNNING] || status[STATUS_FRAME_BUSY])
      tb_fail($sformatf("%s: STATUS 0x%02h, expected QUEUE_HALTED set, QUEUE_RUNNING and FRAME_BUSY clear", what, status));
  endtask

  // queue_frames

  task automatic test_queue_frames();
    case_data cases[4];
    string plusargs[4] = '{"CASE", "CASE_B", "CASE_C", "CASE_D"};
    queued_frame f[4];
    int unsigned first = ring_size - 1;
    longint gaps[$];
    longint gap_sum = 0, gap_max = 0;
    foreach (plusargs[i]) begin
      cases[i] = get_case(plusargs[i]);
      if (cases[i] == null) return;
    end
    for (int i = 1; i < 4; i++) same_scene(cases[0], cases[i]);

    prepare_queue(cases[0], first);
    foreach (f[i]) f[i] = new_frame(cases[i], $sformatf("frame %0d (%s)", i, cases[i].dir), 0, 0, i % 2);
    put(f[0], first);
    put(f[1], next_entry(first));

    // an enabled empty ring fetches nothing
    env.apb.write(REG_DQ_CTRL, 1);
    expect_status(32'h2C, '1, "enabled empty queue");
    env.cycles(300);
    if (desc_reads() != 0) tb_fail("empty ring was fetched from");
    env.apb.read_expect(REG_IRQ_STATUS, 0, '1, "enabled empty queue");

    // two entries, then two more appended while the first frame runs, across the ring's end
    watch_begin();
    env.apb.write(REG_DQ_PROD, next_entry(first, 2));
    while (starts.size() == 0 && env.now() < 200_000) watch_step();
    put(f[2], next_entry(first, 2));
    put(f[3], next_entry(first, 3));
    env.apb.write(REG_DQ_PROD, next_entry(first, 4));
    if (irq_count[IRQ_FRAME_DONE] != 0) tb_fail("test setup: first frame done before the ring was appended to");
    watch(next_entry(first, 4), irq_bit(IRQ_FRAME_DONE) | irq_bit(IRQ_QUEUE_EMPTY), 0, queue_timeout(0, 4),
          "four queued frames");
    wait_engine_idle("four queued frames");
    settle(500, irq_bit(IRQ_FRAME_DONE) | irq_bit(IRQ_QUEUE_EMPTY), "four queued frames");
    expect_count(IRQ_FRAME_DONE, 4, "four queued frames");
    expect_count(IRQ_QUEUE_EMPTY, 1, "four queued frames");
    if (irq_cycle[IRQ_QUEUE_EMPTY].size() == 1 && irq_cycle[IRQ_FRAME_DONE].size() == 4 &&
        irq_cycle[IRQ_QUEUE_EMPTY][0] < irq_cycle[IRQ_FRAME_DONE][3])
      tb_fail("QUEUE_EMPTY seen before the last frame was done");
    env.apb.read_expect(REG_DQ_CONS, next_entry(first, 4), '1, "DQ_CONS after four frames");
    env.apb.read_expect(REG_DQ_PROD, next_entry(first, 4), '1, "DQ_PROD after four frames");
    expect_status(32'h2C, '1, "STATUS after four queued frames");

    foreach (f[i]) begin
      void'(check_frame(f[i], "queued frames"));
      if (fetches_of(f[i].entry) != 1)
        tb_fail($sformatf("entry %0d fetched %0d times", f[i].entry, fetches_of(f[i].entry)));
    end
    if (desc_reads() != 4) tb_fail($sformatf("%0d descriptor reads for four frames", desc_reads()));
    check_no_stray("queued frames");
    check_last_counts(f[3], "queued frames");

    // registers keep what software wrote
    env.apb.read_expect(REG_IMG_TILES, cases[0].reg_value(REG_IMG_TILES, 32'h0101), 32'hFFFF, "IMG_TILES after the queue");
    env.apb.read_expect(REG_RGBA_BASE_LO, cases[0].reg_value(REG_RGBA_BASE_LO, 0), 32'hFFFF_F000, "RGBA_BASE_LO after the queue");
    env.apb.read_expect(REG_DEPTH_BASE_LO, cases[0].reg_value(REG_DEPTH_BASE_LO, 0), 32'hFFFF_F000, "DEPTH_BASE_LO after the queue");
    env.apb.read_expect(REG_POSE_BASE + 12'h0C, cases[0].reg_value(REG_POSE_BASE + 12'h0C, 0), 32'h00FF_FFFF, "POSE[3] after the queue");
    env.apb.read_expect(REG_SCENE_BASE_LO, cases[0].reg_value(REG_SCENE_BASE_LO, 0), 32'hFFFF_F000, "SCENE_BASE_LO after the queue");

    // the gap runs from the last write response of a frame, which its done waits for,
    // to the next frame's start, taken as the read cycle less PERF_CYCLES
    if (starts.size() != 4) begin
      tb_fail($sformatf("%0d frame starts seen in PERF_CYCLES, expected 4", starts.size()));
      return;
    end
    for (int i = 1; i < 4; i++) begin
      longint gap = starts[i] - last_b_of(f[i - 1]);
      $display("queued frames: frame %0d starts %0d cycles after the last write response of frame %0d (first write address after %0d)",
               i, gap, i - 1, first_aw_of(f[i]) - starts[i]);
      if (gap < 0) tb_fail($sformatf("frame %0d started before the last write response of frame %0d", i, i - 1));
      gaps.push_back(gap);
      gap_sum += gap;
      if (gap > gap_max) gap_max = gap;
    end
    env.metric("queue_idle_gap_max_cycles", real'(gap_max));
    env.metric("queue_idle_gap_mean_cycles", real'(gap_sum) / 3.0);
  endtask

  // queue_scene_load

  task automatic test_queue_scene_load();
    case_data a = get_case("CASE");
    case_data b = get_case("CASE_B");
    queued_frame f[4];
    int unsigned first = 2;
    bit [31:0] status;
    if (a == null || b == null) return;
    env.axi.set_timing("quick");
    prepare_queue(a, first);
    place_scene(b, SCENE_B_BASE);

    f[0] = new_frame(a, $sformatf("frame 0 (%s)", a.dir));
    f[1] = new_frame(b, $sformatf("frame 1 (%s, loads its scene)", b.dir), 1, SCENE_B_BASE, 1);
    f[2] = new_frame(b, $sformatf("frame 2 (%s)", b.dir));
    f[3] = new_frame(a, $sformatf("frame 3 (%s, loads its scene back)", a.dir), 1, a.scene_base);
    foreach (f[i]) put(f[i], next_entry(first, i));

    watch_begin();
    env.apb.write(REG_DQ_CTRL, 1);
    env.apb.write(REG_DQ_PROD, next_entry(first, 4));
    watch(next_entry(first, 4), irq_bit(IRQ_FRAME_DONE) | irq_bit(IRQ_QUEUE_EMPTY) | irq_bit(IRQ_SCENE_DONE), 0,
          queue_timeout(0, 4, 2), "queue with two scene loads");
    wait_engine_idle("queue with two scene loads");
    settle(500, irq_bit(IRQ_FRAME_DONE) | irq_bit(IRQ_QUEUE_EMPTY) | irq_bit(IRQ_SCENE_DONE), "queue with two scene loads");
    expect_count(IRQ_FRAME_DONE, 4, "queue with two scene loads");
    expect_count(IRQ_SCENE_DONE, 2, "queue with two scene loads");
    expect_count(IRQ_QUEUE_EMPTY, 1, "queue with two scene loads");
    foreach (f[i]) void'(check_frame(f[i], "queue with scene loads"));
    check_no_stray("queue with scene loads");
    check_last_counts(f[3], "queue with scene loads");

    // each load waits for the frame before it and reads the whole image from its own address
    begin
      int unsigned load_b = 0, load_a = 0, early = 0;
      foreach (env.axi.read_log[i]) begin
        axi_read_log_t r = env.axi.read_log[i];
        if (r.id != AXI_ID_SCENE) continue;
        if (r.addr >= SCENE_B_BASE && r.addr < SCENE_B_BASE + 40'(32 * b.scene_beats)) begin
          load_b++;
          if (r.cycle <= last_b_of(f[0])) early++;
          if (r.cycle >= first_aw_of(f[1]) && first_aw_of(f[1]) >= 0) early++;
        end else if (r.addr >= a.scene_base && r.addr < a.scene_base + 40'(32 * a.scene_beats)) begin
          if (r.cycle > last_b_of(f[0])) begin
            load_a++;
            if (r.cycle <= last_b_of(f[2])) early++;
          end
        end
      end
      if (load_b != LOAD_BURSTS || load_a != LOAD_BURSTS)
        tb_fail($sformatf("%0d bursts from the second scene and %0d from the first scene again, %0d each expected",
                          load_b, load_a, LOAD_BURSTS));
      if (early != 0) tb_fail($sformatf("%0d scene reads overlap the frames around the load", early));
    end
    env.apb.read_expect(REG_SCENE_BASE_LO, a.reg_value(REG_SCENE_BASE_LO, 0), 32'hFFFF_F000, "SCENE_BASE_LO after the queue");
    env.apb.read_expect(REG_SCENE_BASE_HI, a.reg_value(REG_SCENE_BASE_HI, 0), 32'hFF, "SCENE_BASE_HI after the queue");
    env.apb.read(REG_STATUS, status);
    if (status != 32'h2C) tb_fail($sformatf("STATUS 0x%02h after the queue, expected 0x2C", status));
  endtask

  // queue_malformed

  task automatic test_queue_malformed();
    case_data good = get_case("CASE");
    case_data busy = get_case("CASE_B");
    string kinds[4] = '{"zero width", "origin out of range", "unaligned color surface", "unaligned scene address"};
    int unsigned entry = 0;
    if (good == null || busy == null) return;
    same_scene(good, busy);
    env.axi.set_timing("quick");
    prepare_queue(good, entry);
    place_scene(good, SCENE_C_BASE);

    foreach (kinds[k]) begin
      string what = $sformatf("malformed descriptor, %s", kinds[k]);
      queued_frame prior = new_frame(busy, "frame before");
      queued_frame bad = new_frame(good, {"frame with ", kinds[k]});
      queued_frame after = new_frame(good, "frame after");
      int unsigned reads_before = env.axi.read_log.size();
      bit fix = (k % 2 == 0);
      case (k)
        0: bad.words[16][7:0] = 0;
        1: bad.words[27] = 32'h0048_0000;
        2: bad.words[10] = bad.rgba_base[31:0] | 32'h100;
        default: begin
          bad.load = 1;
          bad.scene_base = SCENE_C_BASE;
          build_desc(bad);
          bad.words[8] = SCENE_C_BASE[31:0] | 32'h200;
        end
      endcase
      put(prior, entry);
      put(bad, next_entry(entry));
      put(after, next_entry(entry, 2));

      watch_begin();
      env.apb.write(REG_DQ_CTRL, 1);
      env.apb.write(REG_DQ_PROD, next_entry(entry, 3));
      watch(bad.entry, irq_bit(IRQ_FRAME_DONE) | irq_bit(IRQ_ERR_DESC_BAD), 1, queue_timeout(0, 0) + env.frame_timeout(busy), what);
      settle(3000, irq_bit(IRQ_FRAME_DONE) | irq_bit(IRQ_ERR_DESC_BAD), what);
      check_halt(bad.entry, what);
      void'(check_frame(prior, what));
      check_not_started(bad, what);
      check_not_started(after, what);
      if (scene_reads_count_since(reads_before) != 0)
        tb_fail($sformatf("%s: scene read for a descriptor that was not started", what));
      expect_status(32'h4C, '1, {what, ": STATUS at the halt"});

      // restart by fixing the entry in memory or stepping DQ_CONS past it
      disable_queue(what);
      if (fix) begin
        build_desc(bad);
        put(bad, bad.entry);
      end else begin
        env.apb.write(REG_DQ_CONS, next_entry(bad.entry));
      end
      watch_begin();
      env.apb.write(REG_DQ_CTRL, 1);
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
    check_no_stray("malformed descriptors");
  endtask

  function automatic int unsigned scene_reads_count_since(int unsigned log_before);
    int unsigned count = 0;
    foreach (env.axi.read_log[i])
      if (i >= log_before && env.axi.read_log[i].id == AXI_ID_SCENE) count++;
    return count;
  endfunction

  // queue_both_faults

  // a malformed descriptor whose fetch also gets SLVERR halts the queue with ERR_DESC_READ alone
  task automatic test_queue_both_faults();
    case_data good = get_case("CASE");
    case_data busy = get_case("CASE_B");
    string kinds[2] = '{"zero width", "unaligned scene address with the load flag"};
    int unsigned entry = 3;
    if (good == null || busy == null) return;
    same_scene(good, busy);
    env.axi.set_timing("quick");
    prepare_queue(good, entry);
    place_scene(good, SCENE_C_BASE);

    foreach (kinds[k]) begin
      string what = $sformatf("descriptor with a failed fetch and %s", kinds[k]);
      queued_frame prior = new_frame(busy, "frame before");
      queued_frame bad = new_frame(good, {"frame with ", kinds[k]});
      queued_frame after = new_frame(good, "frame after");
      int unsigned reads_before = env.axi.read_log.size();
      if (k == 0) begin
        bad.words[16][7:0] = 0;
      end else begin
        bad.load = 1;
        bad.scene_base = SCENE_C_BASE;
        build_desc(bad);
        bad.words[8] = SCENE_C_BASE[31:0] | 32'h200;
      end
      put(prior, entry);
      put(bad, next_entry(entry));
      put(after, next_entry(entry, 2));
      env.axi.arm_errors();
      env.axi.add_err_range(0, entry_addr(bad.entry) + 40'(5 * 32), 32, AXI_RESP_SLVERR);

      watch_begin();
      env.apb.write(REG_DQ_CTRL, 1);
      env.apb.write(REG_DQ_PROD, next_entry(entry, 3));
      watch(bad.entry, irq_bit(IRQ_FRAME_DONE) | irq_bit(IRQ_ERR_DESC_READ), 1,
            queue_timeout(0, 0) + env.frame_timeout(busy), what);
      settle(3000, irq_bit(IRQ_FRAME_DONE) | irq_bit(IRQ_ERR_DESC_READ), what);
      check_halt(bad.entry, what);
      if (env.axi.rd_errors_sent != 1) tb_fail($sformatf("test setup: %0d read errors sent, 1 planned", env.axi.rd_errors_sent));
      void'(check_frame(prior, what));
      check_not_started(bad, what);
      check_not_started(after, what);
      if (scene_reads_count_since(reads_before) != 0)
        tb_fail($sformatf("%s: scene read for a descriptor that was not started", what));
      expect_status(32'h4C, '1, {what, ": STATUS at the halt"});

      // restart past the entry
      disable_queue(what);
      env.axi.arm_errors();
      env.apb.write(REG_DQ_CONS, next_entry(bad.entry));
      watch_begin();
      env.apb.write(REG_DQ_CTRL, 1);
      watch(next_entry(entry, 3), irq_bit(IRQ_FRAME_DONE) | irq_bit(IRQ_QUEUE_EMPTY), 0,
            queue_timeout(0, 0) + env.frame_timeout(good), {what, ", restarted"});
      wait_engine_idle(what);
      settle(300, irq_bit(IRQ_FRAME_DONE) | irq_bit(IRQ_QUEUE_EMPTY), {what, ", restarted"});
      expect_count(IRQ_FRAME_DONE, 1, {what, ", restarted"});
      check_not_started(bad, {what, ", skipped"});
      void'(check_frame(after, {what, ", restarted"}));
      env.apb.write(REG_DQ_CTRL, 0);
      entry = next_entry(entry, 3);
    end
    check_no_stray("descriptors with both faults");
  endtask

  // queue_after_reg_frame

  // the frame of a case started through CTRL, on its own surfaces
  function automatic queued_frame reg_frame(case_data c, string name);
    queued_frame f = new();
    f.c          = c;
    f.name       = name;
    f.rgba_base  = c.rgba_base;
    f.depth_base = c.depth_base;
    f.from_regs  = 1;
    frames.push_back(f);
    return f;
  endfunction

  // A frame started from registers before ENABLE is set runs to its end without moving DQ_CONS,
  // and the queue starts nothing before it is done. A halt of the queue leaves it running too.
  task automatic test_queue_after_reg_frame();
    case_data good = get_case("CASE");
    case_data fast = get_case("CASE_B");
    int unsigned entry = 4;
    queued_frame regs, queued, bad;
    bit [31:0] status;
    string what = "descriptor queued behind a frame from registers";
    if (good == null || fast == null) return;
    same_scene(good, fast);
    prepare_queue(good, entry);
    env.clear_surfaces(good);

    regs = reg_frame(good, "frame from registers");
    queued = new_frame(fast, "queued frame");
    put(queued, entry);
    watch_begin();
    env.apb.write(REG_CTRL, 32'h1);
    env.apb.write(REG_DQ_CTRL, 1);
    env.apb.write(REG_DQ_PROD, next_entry(entry));
    env.read_status(status);
    if (!status[STATUS_FRAME_BUSY] || !status[STATUS_QUEUE_RUNNING])
      tb_fail($sformatf("test setup: STATUS 0x%02h, the frame from registers is not busy with the queue running", status));
    watch(next_entry(entry), irq_bit(IRQ_FRAME_DONE) | irq_bit(IRQ_QUEUE_EMPTY), 0,
          queue_timeout(0, 0) + env.frame_timeout(good) + env.frame_timeout(fast), what);
    wait_engine_idle(what);
    settle(500, irq_bit(IRQ_FRAME_DONE) | irq_bit(IRQ_QUEUE_EMPTY), what);
    expect_count(IRQ_FRAME_DONE, 2, what);
    expect_count(IRQ_QUEUE_EMPTY, 1, what);
    env.apb.read_expect(REG_DQ_CONS, next_entry(entry), '1, {what, ": DQ_CONS"});
    void'(check_frame(regs, what));
    void'(check_frame(queued, what));
    $display("%s: last write response of the frame from registers at %0d, first write of the queued frame at %0d",
             what, last_b_of(regs), first_aw_of(queued));
    if (first_aw_of(queued) <= last_b_of(regs))
      tb_fail($sformatf("%s: the queued frame wrote at %0d, before the frame from registers was done at %0d", what,
                        first_aw_of(queued), last_b_of(regs)));
    if (fetches_of(entry) != 1) tb_fail($sformatf("%s: entry fetched %0d times", what, fetches_of(entry)));
    check_last_counts(queued, what);
    env.apb.write(REG_DQ_CTRL, 0);

    // a malformed descriptor halts the queue while a frame from registers runs on
    what = "queue halted beside a frame from registers";
    entry = next_entry(entry);
    env.clear_surfaces(good);
    regs = reg_frame(good, "frame from registers beside a halt");
    bad = new_frame(fast, "zero-width frame");
    bad.words[16][15:8] = 0;
    put(bad, entry);
    watch_begin();
    env.apb.write(REG_CTRL, 32'h1);
    env.apb.write(REG_DQ_CTRL, 1);
    env.apb.write(REG_DQ_PROD, next_entry(entry));
    watch(entry, irq_bit(IRQ_FRAME_DONE) | irq_bit(IRQ_ERR_DESC_BAD), 1, queue_timeout(0, 0) + env.frame_timeout(good), what);
    wait_engine_idle(what);
    settle(500, irq_bit(IRQ_FRAME_DONE) | irq_bit(IRQ_ERR_DESC_BAD), what);
    expect_count(IRQ_FRAME_DONE, 1, what);
    // the fault waits only for frames from the queue, so the halt comes while the frame runs
    if (irq_cycle[IRQ_ERR_DESC_BAD].size() > 0 && irq_cycle[IRQ_FRAME_DONE].size() > 0) begin
      $display("%s: ERR_DESC_BAD seen at %0d, FRAME_DONE at %0d", what, irq_cycle[IRQ_ERR_DESC_BAD][0],
               irq_cycle[IRQ_FRAME_DONE][0]);
      if (irq_cycle[IRQ_ERR_DESC_BAD][0] >= irq_cycle[IRQ_FRAME_DONE][0])
        tb_fail($sformatf("%s: the queue halted only once the frame from registers was done", what));
    end
    check_halt(entry, what);
    void'(check_frame(regs, what));
    check_not_started(bad, what);
    check_last_counts(regs, what);
    disable_queue(what);
    check_no_stray("frames from registers beside the queue");
  endtask

  // queue_load_waits

  // scene read bursts from the image at base since a point of the read log, with the first and last AR
  function automatic void scene_reads_at(bit [39:0] base, int unsigned beats, int unsigned log_before,
                                         output int unsigned count, output longint first, output longint last);
    count = 0;
    first = -1;
    last = -1;
    foreach (env.axi.read_log[i]) begin
      axi_read_log_t r = env.axi.read_log[i];
      if (i < log_before || r.id != AXI_ID_SCENE || r.addr < base || r.addr >= base + 40'(32 * beats)) continue;
      count++;
      if (first < 0) first = r.cycle;
      last = r.cycle;
    end
  endfunction

  // A descriptor's load waits for a load requested through CTRL, and a descriptor's load that runs
  // when ENABLE is cleared ends cleanly with its frame dropped, then runs again once ENABLE is set.
  task automatic test_queue_load_waits();
    case_data a = get_case("CASE");
    case_data b = get_case("CASE_B");
    int unsigned entry = 1;
    int unsigned log_before, count_a, count_b;
    longint first_a, last_a, first_b, last_b, deadline;
    queued_frame fb, fa;
    bit [31:0] status;
    bit [31:0] all_done = irq_bit(IRQ_FRAME_DONE) | irq_bit(IRQ_SCENE_DONE) | irq_bit(IRQ_QUEUE_EMPTY);
    string what = "descriptor load behind a load requested through CTRL";
    if (a == null || b == null) return;
    prepare_queue(a, entry);
    place_scene(b, SCENE_B_BASE);

    fb = new_frame(b, "frame loading the second scene", 1, SCENE_B_BASE);
    put(fb, entry);
    log_before = env.axi.read_log.size();
    watch_begin();
    env.apb.write(REG_CTRL, 32'h2);
    env.apb.write(REG_DQ_PROD, next_entry(entry));
    env.apb.write(REG_DQ_CTRL, 1);
    watch(next_entry(entry), all_done, 0, queue_timeout(0, 0, 2) + env.frame_timeout(b), what);
    wait_engine_idle(what);
    settle(300, all_done, what);
    expect_count(IRQ_SCENE_DONE, 2, what);
    expect_count(IRQ_FRAME_DONE, 1, what);
    void'(check_frame(fb, what));
    check_last_counts(fb, what);
    scene_reads_at(a.scene_base, a.scene_beats, log_before, count_a, first_a, last_a);
    scene_reads_at(SCENE_B_BASE, b.scene_beats, log_before, count_b, first_b, last_b);
    $display("%s: first scene read bursts %0d (cycles %0d to %0d), second %0d (cycles %0d to %0d)", what, count_a,
             first_a, last_a, count_b, first_b, last_b);
    if (count_a != LOAD_BURSTS || count_b != LOAD_BURSTS)
      tb_fail($sformatf("%s: %0d and %0d read bursts, one load of %0d each expected", what, count_a, count_b, LOAD_BURSTS));
    if (first_b <= last_a)
      tb_fail($sformatf("%s: the descriptor's load read at %0d, before the other load's last read at %0d", what,
                        first_b, last_a));
    if (env.axi.ar_beside_other_id == 0)
      tb_fail($sformatf("%s: the descriptor fetch never overlapped the load's reads", what));
    else if (env.axi.r_overtaken == 0 && env.axi.r_interleaved == 0)
      tb_fail($sformatf("%s: the descriptor fetch neither overtook nor interleaved with the load", what));

    // ENABLE cleared while the next descriptor's load runs
    what = "ENABLE cleared in a descriptor's scene load";
    entry = next_entry(entry);
    fa = new_frame(a, "frame loading the first scene back", 1, a.scene_base);
    put(fa, entry);
    log_before = env.axi.read_log.size();
    watch_begin();
    env.apb.write(REG_DQ_PROD, next_entry(entry));
    deadline = env.now() + 50_000;
    do env.read_status(status);
    while (!status[STATUS_SCENE_LOADING] && env.now() < deadline);
    if (!status[STATUS_SCENE_LOADING]) begin
      tb_fail($sformatf("test setup: STATUS 0x%02h, the descriptor's load did not start", status));
      return;
    end
    env.apb.write(REG_DQ_CTRL, 0);
    env.read_status(status);
    if (!status[STATUS_SCENE_LOADING] || status[STATUS_QUEUE_RUNNING])
      tb_fail($sformatf("%s: STATUS 0x%02h right after the write", what, status));
    watch(entry, irq_bit(IRQ_SCENE_DONE), 0, 400_000, what);
    settle(3000, irq_bit(IRQ_SCENE_DONE), what);
    expect_status(32'h0C, '1, {what, ": STATUS after the load"});
    env.apb.read_expect(REG_DQ_CONS, entry, '1, {what, ": DQ_CONS"});
    check_not_started(fa, what);
    scene_reads_at(a.scene_base, a.scene_beats, log_before, count_a, first_a, last_a);
    if (count_a != LOAD_BURSTS) tb_fail($sformatf("%s: %0d read bursts, %0d expected", what, count_a, LOAD_BURSTS));

    what = "ENABLE set again after a load that ran without its frame";
    watch_begin();
    env.apb.write(REG_DQ_CTRL, 1);
    watch(next_entry(entry), all_done, 0, queue_timeout(0, 0, 1) + env.frame_timeout(a), what);
    wait_engine_idle(what);
    settle(300, all_done, what);
    expect_count(IRQ_SCENE_DONE, 1, what);
    expect_count(IRQ_FRAME_DONE, 1, what);
    if (fetches_of(entry) != 2) tb_fail($sformatf("%s: entry fetched %0d times, 2 expected", what, fetches_of(entry)));
    scene_reads_at(a.scene_base, a.scene_beats, log_before, count_a, first_a, last_a);
    if (count_a != 2 * LOAD_BURSTS)
      tb_fail($sformatf("%s: %0d read bursts since the first try, two loads of %0d expected", what, count_a, LOAD_BURSTS));
    void'(check_frame(fa, what));
    check_last_counts(fa, what);
    env.apb.write(REG_DQ_CTRL, 0);
    check_no_stray("descriptor loads");
  endtask

  // queue_err_fetch

  task automatic test_queue_err_fetch();
    case_data good = get_case("CASE");
    case_data fast = get_case("CASE_B");
    int unsigned entry = 5;
    queued_frame f[3];
    queued_frame lone, next;
    if (good == null || fast == null) return;
    same_scene(good, fast);
    prepare_queue(good, entry);

    // SLVERR on one beat of the second descriptor
    f[0] = new_frame(fast, "frame 0");
    f[1] = new_frame(good, "frame 1, fetch fails");
    f[2] = new_frame(fast, "frame 2");
    foreach (f[i]) put(f[i], next_entry(entry, i));
    env.axi.arm_errors();
    env.axi.add_err_range(0, entry_addr(f[1].entry) + 40'(3 * 32), 32, AXI_RESP_SLVERR);
    watch_begin();
    env.apb.write(REG_DQ_CTRL, 1);
    env.apb.write(REG_DQ_PROD, next_entry(entry, 3));
    watch(f[1].entry, irq_bit(IRQ_FRAME_DONE) | irq_bit(IRQ_ERR_DESC_READ), 1, queue_timeout(0, 1), "descriptor fetch with SLVERR");
    settle(2000, irq_bit(IRQ_FRAME_DONE) | irq_bit(IRQ_ERR_DESC_READ), "descriptor fetch with SLVERR");
    check_halt(f[1].entry, "descriptor fetch with SLVERR");
    if (env.axi.reads_out != 0) tb_fail($sformatf("%0d reads outstanding after the failed fetch", env.axi.reads_out));
    if (env.axi.rd_errors_sent != 1) tb_fail($sformatf("test setup: %0d read errors sent, 1 planned", env.axi.rd_errors_sent));
    void'(check_frame(f[0], "descriptor fetch with SLVERR"));
    check_not_started(f[1], "descriptor fetch with SLVERR");
    check_not_started(f[2], "descriptor fetch with SLVERR");

    // restart reads it again
    disable_queue("descriptor fetch with SLVERR");
    env.axi.arm_errors();
    watch_begin();
    env.apb.write(REG_DQ_CTRL, 1);
    watch(next_entry(entry, 3), irq_bit(IRQ_FRAME_DONE) | irq_bit(IRQ_QUEUE_EMPTY), 0, queue_timeout(1, 2),
          "restart after the failed fetch");
    wait_engine_idle("restart after the failed fetch");
    settle(300, irq_bit(IRQ_FRAME_DONE) | irq_bit(IRQ_QUEUE_EMPTY), "restart after the failed fetch");
    expect_count(IRQ_FRAME_DONE, 2, "restart after the failed fetch");
    if (fetches_of(f[1].entry) != 2) tb_fail($sformatf("failed entry fetched %0d times, 2 expected", fetches_of(f[1].entry)));
    void'(check_frame(f[1], "restart after the failed fetch"));
    void'(check_frame(f[2], "restart after the failed fetch"));

    // EXOKAY on the last beat of a descriptor on an idle queue, then skipped
    entry = next_entry(entry, 3);
    lone = new_frame(good, "frame with EXOKAY on its fetch");
    next = new_frame(fast, "frame after the skipped entry");
    put(lone, entry);
    put(next, next_entry(entry));
    env.axi.arm_errors();
    env.axi.add_err_range(0, entry_addr(entry) + 40'(7 * 32), 32, AXI_RESP_EXOKAY);
    watch_begin();
    env.apb.write(REG_DQ_PROD, next_entry(entry));
    watch(entry, irq_bit(IRQ_ERR_DESC_READ), 1, 20_000, "descriptor fetch with EXOKAY");
    settle(1000, irq_bit(IRQ_ERR_DESC_READ), "descriptor fetch with EXOKAY");
    check_halt(entry, "descriptor fetch with EXOKAY");
    check_not_started(lone, "descriptor fetch with EXOKAY");
    disable_queue("descriptor fetch with EXOKAY");
    env.apb.write(REG_DQ_CONS, next_entry(entry));
    env.apb.write(REG_DQ_PROD, next_entry(entry, 2));
    watch_begin();
    env.apb.write(REG_DQ_CTRL, 1);
    watch(next_entry(entry, 2), irq_bit(IRQ_FRAME_DONE) | irq_bit(IRQ_QUEUE_EMPTY), 0, queue_timeout(4, 1),
          "restart past the failed entry");
    settle(300, irq_bit(IRQ_FRAME_DONE) | irq_bit(IRQ_QUEUE_EMPTY), "restart past the failed entry");
    void'(check_frame(next, "restart past the failed entry"));
    check_not_started(lone, "restart past the failed entry");
    if (fetches_of(entry) != 1) tb_fail($sformatf("skipped entry fetched %0d times", fetches_of(entry)));
    check_no_stray("failed fetches");
  endtask

  // queue_err_load

  task automatic test_queue_err_load();
    case_data good = get_case("CASE");
    case_data fast = get_case("CASE_B");
    int unsigned entry = 3;
    queued_frame f[3];
    queued_frame late;
    int unsigned log_mark;
    longint deadline;
    bit [31:0] status;
    if (good == null || fast == null) return;
    same_scene(good, fast);
    env.axi.set_timing("quick");
    prepare_queue(good, entry);
    place_scene(good, SCENE_C_BASE);

    f[0] = new_frame(fast, "frame 0");
    f[1] = new_frame(good, "frame 1, its scene load fails", 1, SCENE_C_BASE);
    f[2] = new_frame(fast, "frame 2");
    foreach (f[i]) put(f[i], next_entry(entry, i));
    env.axi.arm_errors();
    env.axi.add_err_range(0, SCENE_C_BASE + 40'h2000, 32, AXI_RESP_SLVERR);
    watch_begin();
    env.apb.write(REG_DQ_CTRL, 1);
    env.apb.write(REG_DQ_PROD, next_entry(entry, 3));
    watch(f[1].entry, irq_bit(IRQ_FRAME_DONE) | irq_bit(IRQ_SCENE_DONE) | irq_bit(IRQ_ERR_AXI_READ), 1,
          queue_timeout(0, 1, 1), "scene load of a descriptor with SLVERR");
    settle(2000, irq_bit(IRQ_FRAME_DONE) | irq_bit(IRQ_SCENE_DONE) | irq_bit(IRQ_ERR_AXI_READ),
           "scene load of a descriptor with SLVERR");
    check_halt(f[1].entry, "scene load of a descriptor with SLVERR");
    env.apb.read(REG_STATUS, status);
    if (status[STATUS_SCENE_VALID] || status[STATUS_SCENE_LOADING] || status[STATUS_LOAD_PENDING])
      tb_fail($sformatf("STATUS 0x%02h after the failed load of a descriptor", status));
    if (env.axi.reads_out != 0) tb_fail("failed load ended with reads outstanding");
    if (env.axi.rd_errors_sent == 0) tb_fail("test setup: no read error was sent");
    void'(check_frame(f[0], "scene load of a descriptor with SLVERR"));
    check_not_started(f[1], "scene load of a descriptor with SLVERR");
    check_not_started(f[2], "scene load of a descriptor with SLVERR");

    // stepping past it leaves the next frame without a scene
    disable_queue("failed load");
    env.apb.write(REG_DQ_CONS, f[2].entry);
    watch_begin();
    env.apb.write(REG_DQ_CTRL, 1);
    watch(f[2].entry, irq_bit(IRQ_ERR_NO_SCENE), 1, 20_000, "descriptor without a scene");
    settle(1000, irq_bit(IRQ_ERR_NO_SCENE), "descriptor without a scene");
    check_halt(f[2].entry, "descriptor without a scene");
    check_not_started(f[2], "descriptor without a scene");

    // back to the failed entry with the error gone
    disable_queue("descriptor without a scene");
    env.axi.arm_errors();
    env.apb.write(REG_DQ_CONS, f[1].entry);
    watch_begin();
    env.apb.write(REG_DQ_CTRL, 1);
    watch(next_entry(entry, 3), irq_bit(IRQ_FRAME_DONE) | irq_bit(IRQ_SCENE_DONE) | irq_bit(IRQ_QUEUE_EMPTY), 0,
          queue_timeout(1, 2, 1), "restart after the failed load");
    wait_engine_idle("restart after the failed load");
    settle(300, irq_bit(IRQ_FRAME_DONE) | irq_bit(IRQ_SCENE_DONE) | irq_bit(IRQ_QUEUE_EMPTY), "restart after the failed load");
    expect_count(IRQ_FRAME_DONE, 2, "restart after the failed load");
    expect_count(IRQ_SCENE_DONE, 1, "restart after the failed load");
    void'(check_frame(f[1], "restart after the failed load"));
    void'(check_frame(f[2], "restart after the failed load"));
    expect_status(32'h2C, '1, "STATUS after the restarted queue");

    // a load that fails after ENABLE was cleared ends as usual but does not halt the queue
    late = new_frame(good, "frame whose load fails after the queue is disabled", 1, SCENE_C_BASE);
    put(late, next_entry(entry, 3));
    env.axi.arm_errors();
    env.axi.add_err_range(0, SCENE_C_BASE + 40'h8_0000, 32, AXI_RESP_SLVERR);
    log_mark = env.axi.read_log.size();
    deadline = env.now() + 100_000;
    watch_begin();
    env.apb.write(REG_DQ_PROD, next_entry(entry, 4));
    while (scene_reads_count_since(log_mark) == 0 && env.now() < deadline) env.cycles(1);
    env.apb.write(REG_DQ_CTRL, 0);
    watch(late.entry, irq_bit(IRQ_SCENE_DONE) | irq_bit(IRQ_ERR_AXI_READ), 0, 200_000,
          "load failing after the queue is disabled");
    settle(1000, irq_bit(IRQ_SCENE_DONE) | irq_bit(IRQ_ERR_AXI_READ), "load failing after the queue is disabled");
    if (env.axi.rd_errors_sent != 1) tb_fail($sformatf("test setup: %0d read errors sent, 1 planned", env.axi.rd_errors_sent));
    expect_status(32'h08, '1, "STATUS after a load failing in a disabled queue");
    check_not_started(late, "load failing after the queue is disabled");

    env.axi.arm_errors();
    watch_begin();
    env.apb.write(REG_DQ_CTRL, 1);
    watch(next_entry(entry, 4), irq_bit(IRQ_FRAME_DONE) | irq_bit(IRQ_SCENE_DONE) | irq_bit(IRQ_QUEUE_EMPTY), 0,
          queue_timeout(3, 1, 1), "entry of the failed load run again");
    wait_engine_idle("entry of the failed load run again");
    settle(300, irq_bit(IRQ_FRAME_DONE) | irq_bit(IRQ_SCENE_DONE) | irq_bit(IRQ_QUEUE_EMPTY), "entry of the failed load run again");
    void'(check_frame(late, "entry of the failed load run again"));
    check_no_stray("failed descriptor load");
  endtask

  // queue_busy

  task automatic refused_dq_writes(string what);
    bit [11:0] addrs[4] = '{REG_DQ_BASE_LO, REG_DQ_BASE_HI, REG_DQ_SIZE, REG_DQ_CONS};
    foreach (addrs[i]) begin
      bit [31:0] prior, after, rdata;
      bit err;
      env.apb.read(addrs[i], prior);
      env.apb.xfer(1'b1, addrs[i], ~prior, 4'hF, rdata, err);
      if (!err) tb_fail($sformatf("%s: write to 0x%03h completed without PSLVERR", what, addrs[i]));
      env.apb.read(addrs[i], after);
      if (after != prior) tb_fail($sformatf("%s: refused write moved 0x%03h from 0x%08h to 0x%08h", what, addrs[i], prior, after));
    end
  endtask

  task automatic ctrl_refused(bit [31:0] value, string what);
    int unsigned reads = env.axi.read_log.size(), writes = env.axi.aw_count;
    bit [31:0] prior, after;
    env.apb.read(REG_STATUS, prior);
    env.apb.write(REG_CTRL, value);
    env.cycles(20);
    env.apb.read(REG_STATUS, after);
    env.expect_irq(irq_bit(IRQ_ERR_QUEUE_BUSY), what);
    if (!prior[STATUS_FRAME_BUSY] && prior != after)
      tb_fail($sformatf("%s: STATUS 0x%02h before, 0x%02h after", what, prior, after));
    if (!prior[STATUS_FRAME_BUSY] && (env.axi.aw_count != writes))
      tb_fail($sformatf("%s: refused request wrote to memory", what));
    if (value[CTRL_SCENE_LOAD] && !after[STATUS_SCENE_VALID])
      tb_fail($sformatf("%s: SCENE_VALID cleared by a refused load", what));
    if (scene_reads_count_since(reads) != 0) tb_fail($sformatf("%s: refused load read the scene", what));
  endtask

  task automatic test_queue_busy();
    case_data good = get_case("CASE");
    case_data fast = get_case("CASE_B");
    int unsigned entry = 1;
    queued_frame f[5];
    bit [31:0] status;
    if (good == null || fast == null) return;
    same_scene(good, fast);
    prepare_queue(good, entry);
    env.apb.write(REG_IRQ_ENABLE, 0);

    // a slow MLP keeps the frames busy through the register checks made in them
    env.mlp.ready_pct = 10;

    // frame start and scene load refused while the queue is enabled, idle or in a frame
    env.apb.write(REG_DQ_CTRL, 1);
    ctrl_refused(32'h1, "frame start with the queue enabled");
    ctrl_refused(32'h2, "scene load with the queue enabled");
    ctrl_refused(32'h3, "frame start and scene load with the queue enabled");
    refused_dq_writes("queue running and empty");
    f[0] = new_frame(good, "frame 0");
    put(f[0], entry);
    env.apb.write(REG_DQ_PROD, next_entry(entry));
    wait_traffic(16, 0, 200_000);
    env.read_status(status);
    if (!status[STATUS_FRAME_BUSY]) tb_fail("test setup: queued frame not busy");
    ctrl_refused(32'h1, "frame start in a queued frame");
    ctrl_refused(32'h2, "scene load in a queued frame");
    refused_dq_writes("queue running in a frame");
    env.apb.write(REG_DQ_PROD, next_entry(entry));
    env.apb.write(REG_IRQ_ENABLE, irq_bit(IRQ_FRAME_DONE));
    env.wait_frame(null, env.frame_timeout(good), irq_bit(IRQ_QUEUE_EMPTY), "queued frame with refused requests");
    void'(check_frame(f[0], "queued frame with refused requests"));
    entry = next_entry(entry);

    // writes during a fetch held on the bus, whose DECERR must be ignored once the fetch is dropped
    f[1] = new_frame(good, "frame 1, its fetch dropped");
    put(f[1], entry);
    env.axi.arm_errors();
    env.axi.add_err_range(0, entry_addr(entry) + 40'(2 * 32), 32, AXI_RESP_DECERR);
    env.axi.r_hold_id = AXI_ID_DESC;
    env.apb.write(REG_DQ_PROD, next_entry(entry));
    while (fetches_of(entry) == 0 && env.now() < 2_000_000) env.cycles(1);
    env.cycles(5);
    refused_dq_writes("during a descriptor fetch");
    env.apb.write(REG_DQ_CTRL, 1);
    env.apb.write(REG_DQ_CTRL, 0);
    env.read_status(status);
    if (status[STATUS_QUEUE_RUNNING]) tb_fail($sformatf("STATUS 0x%02h with ENABLE cleared in a fetch", status));
    env.axi.r_hold_id = -1;
    env.cycles(2000);
    if (env.axi.reads_out != 0) tb_fail("dropped fetch left reads outstanding");
    check_not_started(f[1], "ENABLE cleared in a fetch");
    env.apb.read_expect(REG_DQ_CONS, entry, '1, "DQ_CONS after the dropped fetch");
    env.apb.read_expect(REG_IRQ_STATUS, 0, '1, "IRQ_STATUS after the dropped fetch with DECERR");
    if (env.axi.rd_errors_sent != 1) tb_fail($sformatf("test setup: %0d read errors sent, 1 planned", env.axi.rd_errors_sent));
    if (fetches_of(entry) != 1) tb_fail($sformatf("entry fetched %0d times while disabled", fetches_of(entry)));
    env.axi.arm_errors();

    // idle and disabled, the queue registers take writes
    env.apb.write(REG_DQ_SIZE, ring_size);
    env.apb.write(REG_DQ_CONS, entry);

    // ENABLE cleared in a frame, which still ends and advances DQ_CONS, and the descriptor behind it dropped
    f[2] = new_frame(fast, "frame 2, not started");
    put(f[2], next_entry(entry));
    env.apb.write(REG_DQ_PROD, next_entry(entry, 2));
    env.apb.write(REG_DQ_CTRL, 1);
    wait_traffic(16, 0, 200_000);
    env.read_status(status);
    if (!status[STATUS_FRAME_BUSY]) tb_fail("test setup: frame 1 not busy");
    env.apb.write(REG_DQ_CTRL, 0);
    refused_dq_writes("queue disabled in a frame");
    env.apb.write(REG_CTRL, 32'h1);
    env.read_status(status);
    if (!status[STATUS_FRAME_BUSY]) tb_fail("test setup: frame 1 ended before the checks made in it");
    env.mlp.ready_pct = 100;
    env.apb.write(REG_IRQ_ENABLE, irq_bit(IRQ_FRAME_DONE));
    env.wait_frame(null, env.frame_timeout(good), irq_bit(IRQ_ERR_START_BUSY), "frame after ENABLE was cleared");
    env.cycles(2000);
    void'(check_frame(f[1], "frame after ENABLE was cleared"));
    check_not_started(f[2], "frame after ENABLE was cleared");
    env.apb.read_expect(REG_DQ_CONS, next_entry(entry), '1, "DQ_CONS after the frame run with ENABLE clear");
    env.apb.read_expect(REG_IRQ_STATUS, 0, '1, "no QUEUE_EMPTY with an entry left");
    expect_status(32'h0C, '1, "disabled queue after its frame");

    // DQ_PROD written in the cycle DQ_CONS advances
    entry = next_entry(entry);
    prod_race(entry, f[2], fast);
    check_no_stray("busy queue");
  endtask

  // the advance of DQ_CONS follows the frame's last write response by a fixed number of cycles,
  // measured on QUEUE_EMPTY, so holding that response places the advance on a chosen edge
  task automatic prod_race(int unsigned entry, queued_frame calib, case_data fast);
    int offsets[4] = '{0, -1, 1, 0};
    int unsigned tiles2 = 2 * fast.tiles();
    longint set_edge, latency;
    int unsigned prod_wait;
    int irq_delay;
    queued_frame cur, extra;
    bit [31:0] irq;

    // the dropped frame is still in the ring, it empties it and gives the timing
    env.apb.write(REG_IRQ_ENABLE, irq_bit(IRQ_QUEUE_EMPTY));
    write_timing(REG_DQ_PROD, next_entry(entry), prod_wait);
    arm_b_hold(tiles2);
    env.apb.write(REG_DQ_CTRL, 1);
    wait_last_b();
    release_b(env.now() + 6);
    first_irq(set_edge, 20_000);
    clear_delay(irq_bit(IRQ_QUEUE_EMPTY), irq_delay);
    latency = set_edge - 1 - irq_delay - env.axi.last_b_cycle;
    $display("DQ_CONS advance and QUEUE_EMPTY %0d cycles after the last write response, irq_o %0d cycles behind IRQ_STATUS, DQ_PROD write %0d cycles",
             latency, irq_delay, prod_wait);
    env.apb.read(REG_IRQ_STATUS, irq);
    env.apb.write(REG_IRQ_STATUS, irq);
    void'(check_frame(calib, "frame for the timing of DQ_CONS"));
    entry = next_entry(entry);

    cur = new_frame(fast, "frame before race 0");
    put(cur, entry);
    arm_b_hold(tiles2);
    env.apb.write(REG_DQ_PROD, next_entry(entry));
    foreach (offsets[k]) begin
      string what = $sformatf("DQ_PROD written %0d cycles from the DQ_CONS advance", offsets[k]);
      longint b_edge, write_edge, done;
      extra = new_frame(fast, $sformatf("frame appended in race %0d", k));
      put(extra, next_entry(entry));
      wait_last_b();
      b_edge = env.now() + 8 + prod_wait;
      write_edge = b_edge + latency + offsets[k];
      env.axi.b_release_at = b_edge;
      write_at(REG_DQ_PROD, next_entry(entry, 2), write_edge, prod_wait, done);
      // the appended frame needs far more than these cycles before its first write response
      env.cycles(2);
      if (k + 1 < $size(offsets)) arm_b_hold(tiles2);
      else env.axi.b_hold = 0;
      if (env.axi.last_b_cycle != b_edge || done != write_edge)
        tb_fail($sformatf("%s: test setup missed its timing, response at %0d (planned %0d), write at %0d (planned %0d)",
                          what, env.axi.last_b_cycle, b_edge, done, write_edge));
      env.apb.read(REG_IRQ_STATUS, irq);
      env.apb.write(REG_IRQ_STATUS, irq);
      if (irq[IRQ_QUEUE_EMPTY] != (offsets[k] >= 0))
        tb_fail($sformatf("%s: QUEUE_EMPTY %0b, expected %0b (IRQ_STATUS %s)", what, irq[IRQ_QUEUE_EMPTY],
                          offsets[k] >= 0, irq_text(irq)));
      $display("%s: IRQ_STATUS %s", what, irq_text(irq));
      env.apb.read_expect(REG_DQ_PROD, next_entry(entry, 2), '1, {what, ": DQ_PROD"});
      void'(check_frame(cur, what));
      cur = extra;
      entry = next_entry(entry);
    end

    // the last appended frame empties the ring
    env.wait_irq(irq_bit(IRQ_QUEUE_EMPTY), env.frame_timeout(fast) + 20_000, "last appended frame", irq);
    env.expect_irq(irq_bit(IRQ_QUEUE_EMPTY) | irq_bit(IRQ_FRAME_DONE), "last appended frame");
    void'(check_frame(extra, "last appended frame"));
    env.apb.read_expect(REG_DQ_CONS, next_entry(entry), '1, "DQ_CONS after the races");
  endtask

  // queue_ring_ends

  function automatic int unsigned fetches_since(int unsigned entry, int unsigned log_before);
    int unsigned count = 0;
    foreach (env.axi.read_log[i])
      if (i >= log_before && env.axi.read_log[i].id == AXI_ID_DESC && env.axi.read_log[i].addr == entry_addr(entry))
        count++;
    return count;
  endfunction

  // a disabled, idle queue given another size; indices go to 0 first, as neither may exceed DQ_SIZE
  task automatic resize_ring(int unsigned size, int unsigned first);
    env.apb.write(REG_DQ_CONS, 0);
    env.apb.write(REG_DQ_PROD, 0);
    ring_size = size;
    setup_ring(first);
  endtask

  task automatic prod_refused(bit [31:0] value, bit [31:0] held, string what);
    bit [31:0] rdata;
    bit err;
    env.apb.xfer(1'b1, REG_DQ_PROD, value, 4'hF, rdata, err);
    if (!err) tb_fail($sformatf("%s: DQ_PROD = %0d completed without PSLVERR", what, value));
    env.apb.read_expect(REG_DQ_PROD, held, '1, {what, ": DQ_PROD after the refused write"});
  endtask

  task automatic test_queue_ring_ends();
    case_data good = get_case("CASE");
    case_data fast = get_case("CASE_B");
    queued_frame f;
    int unsigned entry, log_before;
    if (good == null || fast == null) return;
    same_scene(good, fast);
    prepare_queue(good, 0);

    // a ring of one entry is always empty, so DQ_PROD cannot leave 0
    resize_ring(0, 0);
    prod_refused(1, 0, "ring of one entry");
    watch_begin();
    env.apb.write(REG_DQ_CTRL, 1);
    expect_status(32'h2C, '1, "enabled ring of one entry");
    settle(300, 0, "ring of one entry");
    if (desc_reads() != 0) tb_fail("a ring of one entry was fetched from");
    disable_queue("ring of one entry");

    // two entries hold one descriptor at a time, both indices wrap from 1 to 0
    resize_ring(1, 1);
    env.apb.write(REG_DQ_CTRL, 1);
    entry = 1;
    for (int i = 0; i < 3; i++) begin
      string what = $sformatf("ring of two entries, frame %0d at entry %0d", i, entry);
      f = new_frame(i == 1 ? good : fast, $sformatf("frame %0d", i));
      put(f, entry);
      watch_begin();
      env.apb.write(REG_DQ_PROD, next_entry(entry));
      if (i == 0) prod_refused(2, next_entry(entry), "ring of two entries");
      watch(next_entry(entry), irq_bit(IRQ_FRAME_DONE) | irq_bit(IRQ_QUEUE_EMPTY), 0,
            queue_timeout(frames.size() - 1, 1), what);
      wait_engine_idle(what);
      settle(300, irq_bit(IRQ_FRAME_DONE) | irq_bit(IRQ_QUEUE_EMPTY), what);
      expect_count(IRQ_FRAME_DONE, 1, what);
      expect_count(IRQ_QUEUE_EMPTY, 1, what);
      void'(check_frame(f, what));
      if (desc_reads() != i + 1) tb_fail($sformatf("%s: %0d descriptor reads in all", what, desc_reads()));
      entry = next_entry(entry);
    end
    disable_queue("ring of two entries");

    // 256 entries: the races of DQ_PROD with the advance of DQ_CONS run across the end of the ring
    resize_ring(255, 253);
    env.apb.write(REG_IRQ_STATUS, IRQ_ALL);
    log_before = env.axi.read_log.size();
    f = new_frame(fast, "first frame");
    put(f, 253);
    env.apb.write(REG_DQ_PROD, 254);
    prod_race(253, f, fast);
    for (int k = 0; k < 6; k++) begin
      int unsigned e = next_entry(253, k);
      if (fetches_since(e, log_before) != 1)
        tb_fail($sformatf("ring of 256 entries: entry %0d fetched %0d times", e, fetches_since(e, log_before)));
    end
    env.apb.read_expect(REG_DQ_CONS, 3, '1, "DQ_CONS after the ring of 256 entries wrapped");
    check_no_stray("ring sizes");
  endtask

  // queue_drop_bad

  task automatic test_queue_drop_bad();
    case_data good = get_case("CASE");
    case_data fast = get_case("CASE_B");
    queued_frame first, prior, bad;
    int unsigned log_before;
    longint deadline;
    bit [31:0] status;
    if (good == null || fast == null) return;
    same_scene(good, fast);
    prepare_queue(good, 3);

    // a fetch beside a scene load requested through CTRL before ENABLE, its beats interleaved with the load's
    first = new_frame(fast, "frame queued behind a register scene load");
    put(first, 3);
    env.apb.write(REG_DQ_PROD, 4);
    watch_begin();
    env.apb.write(REG_CTRL, 32'h2);
    env.apb.write(REG_DQ_CTRL, 1);
    watch(4, irq_bit(IRQ_FRAME_DONE) | irq_bit(IRQ_SCENE_DONE) | irq_bit(IRQ_QUEUE_EMPTY), 0,
          queue_timeout(0, 1, 1), "queued frame behind a register scene load");
    wait_engine_idle("queued frame behind a register scene load");
    void'(check_frame(first, "queued frame behind a register scene load"));
    $display("read bursts overtaken %0d, read beats interleaved %0d", env.axi.r_overtaken, env.axi.r_interleaved);
    if (env.axi.r_overtaken == 0 && env.axi.r_interleaved == 0)
      tb_fail("the descriptor fetch neither overtook nor interleaved with the scene load");

    // a malformed descriptor fetched while the frame before it runs, then dropped by clearing ENABLE
    env.mlp.ready_pct = 10;
    prior = new_frame(good, "frame running while the next descriptor is dropped");
    bad = new_frame(good, "zero-width frame, dropped");
    bad.words[16][7:0] = 0;
    put(prior, 4);
    put(bad, 5);
    log_before = env.axi.read_log.size();
    watch_begin();
    env.apb.write(REG_DQ_PROD, 6);
    deadline = env.now() + 200_000;
    while ((fetches_since(5, log_before) == 0 || env.axi.reads_out != 0) && env.now() < deadline) env.cycles(1);
    env.read_status(status);
    if (fetches_since(5, log_before) != 1 || !status[STATUS_FRAME_BUSY])
      tb_fail($sformatf("test setup: %0d fetches of the malformed entry, STATUS 0x%02h", fetches_since(5, log_before),
                        status));
    env.apb.write(REG_DQ_CTRL, 0);
    env.mlp.ready_pct = 100;
    watch(5, irq_bit(IRQ_FRAME_DONE), 0, queue_timeout(frames.size() - 2, 1), "malformed descriptor dropped");
    wait_engine_idle("malformed descriptor dropped");
    settle(2000, irq_bit(IRQ_FRAME_DONE), "malformed descriptor dropped");
    void'(check_frame(prior, "malformed descriptor dropped"));
    check_not_started(bad, "malformed descriptor dropped");
    expect_status(32'h0C, '1, "malformed descriptor dropped, queue disabled and not halted");

    // enabled again, the entry is fetched again and now checked
    watch_begin();
    env.apb.write(REG_DQ_CTRL, 1);
    watch(5, irq_bit(IRQ_ERR_DESC_BAD), 1, 20_000, "malformed descriptor fetched again");
    settle(1000, irq_bit(IRQ_ERR_DESC_BAD), "malformed descriptor fetched again");
    check_halt(5, "malformed descriptor fetched again");
    if (fetches_since(5, log_before) != 2)
      tb_fail($sformatf("malformed entry fetched %0d times, expected twice", fetches_since(5, log_before)));
    check_not_started(bad, "malformed descriptor fetched again");
    disable_queue("malformed descriptor fetched again");
    env.apb.write(REG_DQ_CONS, 6);
    check_no_stray("dropped malformed descriptor");
  endtask

  // queue_stop_race

  // ENABLE cleared by a write swept one cycle at a time across the start of the descriptor's frame
  task automatic test_queue_stop_race();
    case_data good = get_case("CASE");
    case_data fast = get_case("CASE_B");
    int unsigned entry = 2;
    int unsigned write_wait;
    int first_offset, first_start = -1;
    int unsigned starts_seen = 0;
    queued_frame f;
    if (good == null || fast == null) return;
    same_scene(good, fast);
    prepare_queue(good, entry);
    env.apb.write(REG_IRQ_ENABLE, 0);

    // the fetch is answered at a fixed pace with fixed gaps, so the start follows the ENABLE write by a
    // fixed number of cycles
    env.axi.ar_pace      = 1;
    env.axi.r_pace_gap   = 3;
    env.axi.r_valid_pct  = 100;
    env.axi.r_lat_min    = 2;
    env.axi.r_lat_max    = 2;
    env.axi.r_switch_pct = 0;
    write_timing(REG_DQ_CTRL, 0, write_wait);
    first_offset = int'(write_wait) + 2;

    f = new_frame(fast, "frame 0");
    put(f, entry);
    env.apb.write(REG_DQ_PROD, next_entry(entry));
    for (int offset = first_offset; offset < 160 && starts_seen < 3; offset++) begin
      string what = $sformatf("ENABLE cleared %0d cycles after it was set", offset);
      int unsigned log_before = env.axi.read_log.size();
      int unsigned writes_before = env.axi.aw_count;
      longint enable_done, done, deadline;
      bit [31:0] status, irq, cons;

      env.apb.write(REG_DQ_CTRL, 1);
      enable_done = env.apb.done_cycle;
      write_at(REG_DQ_CTRL, 0, enable_done + longint'(offset), write_wait, done);
      if (done != enable_done + longint'(offset))
        tb_fail($sformatf("%s: test setup missed its timing, write at %0d, planned %0d", what, done,
                          enable_done + longint'(offset)));

      // a started frame runs to its end, a dropped one leaves nothing behind
      deadline = env.now() + longint'(env.frame_timeout(fast));
      do env.read_status(status);
      while (status[STATUS_FRAME_BUSY] && env.now() < deadline);
      env.cycles(300);
      if (env.axi.reads_out != 0) tb_fail($sformatf("%s: %0d reads outstanding", what, env.axi.reads_out));
      env.apb.read(REG_DQ_CONS, cons);
      env.apb.read(REG_IRQ_STATUS, irq);
      env.apb.write(REG_IRQ_STATUS, irq);
      if (fetches_since(entry, log_before) != 1)
        tb_fail($sformatf("%s: entry %0d fetched %0d times", what, entry, fetches_since(entry, log_before)));

      if (cons == next_entry(entry)) begin
        $display("%s: frame started and ran", what);
        if (first_start < 0) first_start = offset;
        starts_seen++;
        if (irq != (irq_bit(IRQ_FRAME_DONE) | irq_bit(IRQ_QUEUE_EMPTY)))
          tb_fail($sformatf("%s: IRQ_STATUS %s after the frame", what, irq_text(irq)));
        void'(check_frame(f, what));
        wait_engine_idle(what);
        expect_status(32'h0C, '1, {what, ", disabled queue after its frame"});
        entry = next_entry(entry);
        f = new_frame(fast, $sformatf("frame %0d", starts_seen));
        put(f, entry);
        env.apb.write(REG_DQ_PROD, next_entry(entry));
      end else begin
        $display("%s: descriptor dropped", what);
        if (cons != entry) tb_fail($sformatf("%s: DQ_CONS %0d, expected %0d or %0d", what, cons, entry, next_entry(entry)));
        if (first_start >= 0)
          tb_fail($sformatf("%s: dropped, though a write %0d cycles after ENABLE let the frame start", what, first_start));
        if (irq != 0) tb_fail($sformatf("%s: IRQ_STATUS %s after a dropped descriptor", what, irq_text(irq)));
        if (env.axi.aw_count != writes_before) tb_fail($sformatf("%s: a dropped descriptor wrote to memory", what));
        expect_status(32'h0C, '1, {what, ", disabled queue after a dropped descriptor"});
      end
    end

    $display("first write clearing ENABLE that let the frame start: %0d cycles after the ENABLE write", first_start);
    if (first_start < 0) tb_fail("no write clearing ENABLE let the frame start");
    else if (first_start == first_offset) tb_fail("test setup: the earliest write clearing ENABLE did not stop the frame");
    if (starts_seen < 3) tb_fail($sformatf("test setup: %0d frames started in the sweep, 3 planned", starts_seen));
    check_no_stray("ENABLE cleared around a start");
  endtask

  // cycles from a frame's last write response to its last cycle, from FRAME_DONE on irq_o, which
  // must be enabled alone
  task automatic frame_end_latency(case_data c, output longint latency);
    longint set_edge;
    int irq_delay;
    env.clear_surfaces(c);
    arm_b_hold(2 * c.tiles());
    env.start_frame();
    wait_last_b();
    release_b(env.now() + 6);
    first_irq(set_edge, 20_000);
    clear_delay(irq_bit(IRQ_FRAME_DONE), irq_delay);
    latency = set_edge - 1 - irq_delay - env.axi.last_b_cycle;
    $display("frame's last cycle %0d cycles after its last write response, irq_o %0d cycles behind IRQ_STATUS",
             latency, irq_delay);
    env.check_idle_after("frame for the timing of FRAME_DONE");
    void'(env.sb.compare(c, "frame for the timing of FRAME_DONE"));
  endtask

  // start_at_frame_end

  // FRAME_DONE follows the frame's last write response by a fixed number of cycles, so holding
  // that response places the frame's last cycle on a chosen edge. A FRAME_START write completing
  // in that cycle or later is decided with FRAME_BUSY clear and accepted, an earlier one is refused
  // with ERR_START_BUSY.
  task automatic test_start_at_frame_end();
    case_data c = get_case("CASE");
    int offsets[6] = '{-3, -2, -1, 0, 1, 2};
    int unsigned tiles2, ctrl_wait;
    longint latency;
    bit [31:0] irq, status;
    if (c == null) return;
    tiles2 = 2 * c.tiles();
    env.prepare(c);
    env.apb.write(REG_IRQ_ENABLE, irq_bit(IRQ_FRAME_DONE));
    write_timing(REG_CTRL, 32'h0, ctrl_wait);

    frame_end_latency(c, latency);
    $display("CTRL write %0d cycles from setup to completion", ctrl_wait);

    foreach (offsets[k]) begin
      string what = $sformatf("FRAME_START completing %0d cycles from the frame's last cycle", offsets[k]);
      bit accept = (offsets[k] >= 0);
      longint b_edge, write_edge, done;
      env.clear_surfaces(c);
      arm_b_hold(tiles2);
      env.start_frame();
      wait_last_b();
      b_edge = env.now() + 8 + ctrl_wait;
      write_edge = b_edge + latency + offsets[k];
      env.axi.b_release_at = b_edge;
      write_at(REG_CTRL, 32'h1, write_edge, ctrl_wait, done);
      while (env.now() <= b_edge + latency + 2) env.cycles(1);
      env.axi.b_hold = 0;
      if (env.axi.last_b_cycle != b_edge || done != write_edge)
        tb_fail($sformatf("%s: test setup missed its timing, response at %0d (planned %0d), write at %0d (planned %0d)",
                          what, env.axi.last_b_cycle, b_edge, done, write_edge));
      env.read_status(status);
      env.apb.read(REG_IRQ_STATUS, irq);
      env.apb.write(REG_IRQ_STATUS, irq);
      $display("%s: STATUS 0x%02h, IRQ_STATUS %s", what, status, irq_text(irq));
      if (irq != (irq_bit(IRQ_FRAME_DONE) | (accept ? 32'h0 : irq_bit(IRQ_ERR_START_BUSY))))
        tb_fail($sformatf("%s: IRQ_STATUS %s, the start should be %s", what, irq_text(irq), accept ? "accepted" : "refused"));
      if (status[STATUS_FRAME_BUSY] != accept)
        tb_fail($sformatf("%s: STATUS 0x%02h, the start should be %s", what, status, accept ? "accepted" : "refused"));
      if (status[STATUS_FRAME_BUSY]) begin
        env.frame_start_cycle = done;
        env.mlp.clear_stats();
        env.wait_frame(c, env.frame_timeout(c), 0, {what, ", second frame"});
        void'(env.sb.compare(c, {what, ", both frames"}, 2));
      end else begin
        env.check_idle_after(what);
        env.cycles(300);
        void'(env.sb.compare(c, what));
      end
    end

    // SCENE_LOAD one cycle before and in the frame's last cycle: refused, then held and run
    env.apb.write(REG_IRQ_ENABLE, irq_bit(IRQ_FRAME_DONE) | irq_bit(IRQ_SCENE_DONE));
    for (int offset = -1; offset <= 0; offset++) begin
      string what = $sformatf("SCENE_LOAD completing %0d cycles from the frame's last cycle", offset);
      bit held = (offset >= 0);
      int unsigned reads;
      longint b_edge, write_edge, done;
      env.clear_surfaces(c);
      arm_b_hold(tiles2);
      env.start_frame();
      wait_last_b();
      reads = env.axi.ar_count;
      b_edge = env.now() + 8 + ctrl_wait;
      write_edge = b_edge + latency + offset;
      env.axi.b_release_at = b_edge;
      write_at(REG_CTRL, 32'h2, write_edge, ctrl_wait, done);
      while (env.now() <= b_edge + latency + 2) env.cycles(1);
      env.axi.b_hold = 0;
      if (env.axi.last_b_cycle != b_edge || done != write_edge)
        tb_fail($sformatf("%s: test setup missed its timing, response at %0d (planned %0d), write at %0d (planned %0d)",
                          what, env.axi.last_b_cycle, b_edge, done, write_edge));
      if (held) begin
        env.wait_irq(irq_bit(IRQ_SCENE_DONE), 400_000, what, irq);
        env.expect_irq(irq_bit(IRQ_FRAME_DONE) | irq_bit(IRQ_SCENE_DONE), what);
      end else begin
        env.cycles(300);
        env.expect_irq(irq_bit(IRQ_FRAME_DONE) | irq_bit(IRQ_ERR_LOAD_BUSY), what);
      end
      env.read_status(status);
      $display("%s: STATUS 0x%02h, %0d read bursts", what, status, env.axi.ar_count - reads);
      if (status != 32'h0C) tb_fail($sformatf("%s: STATUS 0x%02h, expected 0x0C", what, status));
      if (env.axi.ar_count - reads != (held ? LOAD_BURSTS : 0))
        tb_fail($sformatf("%s: %0d read bursts, expected %0d", what, env.axi.ar_count - reads, held ? LOAD_BURSTS : 0));
      void'(env.sb.compare(c, what));
    end
  endtask

  // read beats placed on a chosen edge

  function automatic void arm_r_hold(bit [39:0] addr);
    env.axi.r_hold_beat = 1;
    env.axi.r_hold_addr = addr;
    env.axi.r_release_at = -1;
  endfunction

  // until the held beat is the only read data left and is due
  task automatic wait_last_r(longint unsigned timeout);
    longint deadline = env.now() + longint'(timeout);
    while (!(env.axi.reads_out == 1 && env.axi.held_beat(0) && env.axi.rd_q[0].due <= env.axi.cyc && !env.axi.r_drv) &&
           env.now() < deadline)
      env.cycles(1);
    env.cycles(4);
    if (!(env.axi.reads_out == 1 && env.axi.held_beat(0)))
      tb_fail($sformatf("test setup: %0d reads outstanding where one held beat was planned", env.axi.reads_out));
  endtask

  // the held beat is taken on the clock edge after the sample at cycle target
  task automatic release_r(longint target);
    env.axi.r_release_at = target;
    while (env.now() <= target) env.cycles(1);
    env.cycles(1);
    if (env.axi.last_r_hold_cycle != target)
      tb_fail($sformatf("test setup: held read beat taken at %0d, planned %0d", env.axi.last_r_hold_cycle, target));
  endtask

  // halt_disable_race

  // A malformed descriptor on an idle queue halts it a fixed number of cycles after the last beat of
  // its fetch, so holding that beat places the halt on a chosen edge. A DQ_CTRL write of 0 landing
  // in the halt's cycle or later leaves ERR_DESC_BAD set with ENABLE and QUEUE_HALTED clear; one
  // landing earlier drops the descriptor with its fault.
  task automatic test_halt_disable_race();
    case_data good = get_case("CASE");
    case_data busy = get_case("CASE_B");
    int offsets[5] = '{-2, -1, 0, 1, 2};
    int unsigned entry = 2;
    int unsigned ctrl_wait;
    int irq_delay;
    longint set_edge, latency;
    bit [31:0] irq;
    bit [39:0] last_beat;
    queued_frame bad;
    if (good == null || busy == null) return;
    same_scene(good, busy);
    prepare_queue(good, entry);
    env.apb.write(REG_IRQ_ENABLE, irq_bit(IRQ_ERR_DESC_BAD));
    write_timing(REG_DQ_CTRL, 0, ctrl_wait);
    bad = new_frame(busy, "zero-width frame");
    bad.words[16][7:0] = 0;
    put(bad, entry);
    last_beat = entry_addr(entry) + 40'(32 * (DESC_BEATS - 1));

    arm_r_hold(last_beat);
    env.apb.write(REG_DQ_PROD, next_entry(entry));
    env.apb.write(REG_DQ_CTRL, 1);
    wait_last_r(20_000);
    release_r(env.now() + 6);
    first_irq(set_edge, 20_000);
    clear_delay(irq_bit(IRQ_ERR_DESC_BAD), irq_delay);
    latency = set_edge - 1 - irq_delay - env.axi.last_r_hold_cycle;
    $display("halt %0d cycles after the last beat of the fetch, irq_o %0d cycles behind IRQ_STATUS, DQ_CTRL write %0d cycles",
             latency, irq_delay, ctrl_wait);
    check_halt(entry, "halt for the timing");
    disable_queue("halt for the timing");

    foreach (offsets[k]) begin
      string what = $sformatf("ENABLE cleared by a write completing %0d cycles from the halt", offsets[k]);
      bit halted = (offsets[k] >= 0);
      longint r_edge, done;
      bit [31:0] status;
      arm_r_hold(last_beat);
      env.apb.write(REG_DQ_CTRL, 1);
      wait_last_r(20_000);
      r_edge = env.now() + 8 + ctrl_wait;
      env.axi.r_release_at = r_edge;
      write_at(REG_DQ_CTRL, 0, r_edge + latency + offsets[k], ctrl_wait, done);
      while (env.now() <= r_edge + latency + 2) env.cycles(1);
      if (env.axi.last_r_hold_cycle != r_edge || done != r_edge + latency + offsets[k])
        tb_fail($sformatf("%s: test setup missed its timing, beat at %0d (planned %0d), write at %0d (planned %0d)",
                          what, env.axi.last_r_hold_cycle, r_edge, done, r_edge + latency + offsets[k]));
      env.cycles(200);
      env.apb.read(REG_IRQ_STATUS, irq);
      env.apb.write(REG_IRQ_STATUS, irq);
      env.read_status(status);
      $display("%s: STATUS 0x%02h, IRQ_STATUS %s", what, status, irq_text(irq));
      if (irq != (halted ? irq_bit(IRQ_ERR_DESC_BAD) : 32'h0))
        tb_fail($sformatf("%s: IRQ_STATUS %s, expected %s", what, irq_text(irq),
                          halted ? "ERR_DESC_BAD" : "none, the descriptor dropped"));
      if (status != 32'h0C) tb_fail($sformatf("%s: STATUS 0x%02h, expected 0x0C", what, status));
      env.apb.read_expect(REG_DQ_CONS, entry, '1, {what, ": DQ_CONS"});
      env.apb.read_expect(REG_DQ_CTRL, 0, '1, {what, ": DQ_CTRL"});
    end
    check_not_started(bad, "halt and ENABLE in one cycle");
    check_no_stray("halt and ENABLE in one cycle");
  endtask

  // ring_write_at_frame_end

  // A DQ_CONS write is checked in its first access cycle: while FRAME_BUSY is set there it is
  // refused with PSLVERR, even when the frame ends before the write completes.
  task automatic test_ring_write_at_frame_end();
    case_data c = get_case("CASE");
    int unsigned tiles2, cons_wait;
    longint latency;
    bit [31:0] cons = 0;
    if (c == null) return;
    tiles2 = 2 * c.tiles();
    env.prepare(c);
    setup_ring(0);
    env.apb.write(REG_IRQ_ENABLE, irq_bit(IRQ_FRAME_DONE));
    write_timing(REG_DQ_CONS, 0, cons_wait);

    frame_end_latency(c, latency);
    $display("DQ_CONS write %0d cycles from setup to completion", cons_wait);

    // the first access cycle is cons_wait - 1 cycles before the completion
    for (int offset = -1; offset <= int'(cons_wait) + 1; offset++) begin
      string what = $sformatf("DQ_CONS write completing %0d cycles from the frame's last cycle", offset);
      bit accept = (offset >= int'(cons_wait));
      bit [31:0] value = (cons + 1) % (ring_size + 1);
      bit [31:0] data;
      bit err;
      longint b_edge, write_edge;
      env.clear_surfaces(c);
      arm_b_hold(tiles2);
      env.start_frame();
      wait_last_b();
      b_edge = env.now() + 8 + cons_wait;
      write_edge = b_edge + latency + offset;
      env.axi.b_release_at = b_edge;
      @(negedge env.ctl.clk);
      while (env.now() < write_edge - longint'(cons_wait) - 1) @(negedge env.ctl.clk);
      env.apb.xfer(1'b1, REG_DQ_CONS, value, 4'hF, data, err);
      while (env.now() <= b_edge + latency + 2) env.cycles(1);
      env.axi.b_hold = 0;
      if (env.axi.last_b_cycle != b_edge || env.apb.done_cycle != write_edge)
        tb_fail($sformatf("%s: test setup missed its timing, response at %0d (planned %0d), write at %0d (planned %0d)",
                          what, env.axi.last_b_cycle, b_edge, env.apb.done_cycle, write_edge));
      env.expect_irq(irq_bit(IRQ_FRAME_DONE), what);
      env.apb.read(REG_DQ_CONS, data);
      $display("%s: PSLVERR %0b, DQ_CONS %0d", what, err, data);
      if (err == accept)
        tb_fail($sformatf("%s: PSLVERR %0b, the write should be %s", what, err, accept ? "taken" : "refused"));
      if (data != (accept ? value : cons))
        tb_fail($sformatf("%s: DQ_CONS %0d, expected %0d", what, data, accept ? value : cons));
      cons = data;
      env.check_idle_after(what);
      void'(env.sb.compare(c, what));
    end
    env.apb.write(REG_DQ_CONS, 0);
  endtask

  // start_at_load_end

  // SCENE_VALID and SCENE_DONE set a fixed number of cycles after the load's last read beat, so
  // holding that beat places the end of the load on a chosen edge. A FRAME_START write completing
  // in the load's last cycle or later is decided with SCENE_VALID set and accepted, an earlier one
  // is refused with ERR_NO_SCENE.
  task automatic test_start_at_load_end();
    case_data c = get_case("CASE");
    int offsets[4] = '{-2, -1, 0, 1};
    int unsigned ctrl_wait;
    int irq_delay;
    longint set_edge, latency;
    bit [31:0] irq, status;
    bit [39:0] last_beat;
    if (c == null) return;
    env.prepare(c);
    env.apb.write(REG_IRQ_ENABLE, irq_bit(IRQ_SCENE_DONE) | irq_bit(IRQ_FRAME_DONE));
    write_timing(REG_CTRL, 32'h0, ctrl_wait);
    last_beat = c.scene_base + 40'(32 * (c.scene_beats - 1));

    arm_r_hold(last_beat);
    env.apb.write(REG_CTRL, 32'h2);
    wait_last_r(400_000);
    release_r(env.now() + 6);
    first_irq(set_edge, 20_000);
    clear_delay(irq_bit(IRQ_SCENE_DONE), irq_delay);
    latency = set_edge - 1 - irq_delay - env.axi.last_r_hold_cycle;
    $display("load's last cycle %0d cycles after its last read beat, irq_o %0d cycles behind IRQ_STATUS, CTRL write %0d cycles",
             latency, irq_delay, ctrl_wait);
    env.read_status(status);
    if (status != 32'h0C) tb_fail($sformatf("STATUS 0x%02h after the load for the timing", status));

    foreach (offsets[k]) begin
      string what = $sformatf("FRAME_START completing %0d cycles from the load's last cycle", offsets[k]);
      bit accept = (offsets[k] >= 0);
      longint r_edge, write_edge, done;
      env.clear_surfaces(c);
      arm_r_hold(last_beat);
      env.apb.write(REG_CTRL, 32'h2);
      wait_last_r(400_000);
      r_edge = env.now() + 8 + ctrl_wait;
      write_edge = r_edge + latency + offsets[k];
      env.axi.r_release_at = r_edge;
      env.mlp.clear_stats();
      write_at(REG_CTRL, 32'h1, write_edge, ctrl_wait, done);
      while (env.now() <= r_edge + latency + 2) env.cycles(1);
      if (env.axi.last_r_hold_cycle != r_edge || done != write_edge)
        tb_fail($sformatf("%s: test setup missed its timing, beat at %0d (planned %0d), write at %0d (planned %0d)",
                          what, env.axi.last_r_hold_cycle, r_edge, done, write_edge));
      env.read_status(status);
      env.apb.read(REG_IRQ_STATUS, irq);
      env.apb.write(REG_IRQ_STATUS, irq);
      $display("%s: STATUS 0x%02h, IRQ_STATUS %s", what, status, irq_text(irq));
      if (irq != (irq_bit(IRQ_SCENE_DONE) | (accept ? 32'h0 : irq_bit(IRQ_ERR_NO_SCENE))))
        tb_fail($sformatf("%s: IRQ_STATUS %s, the start should be %s", what, irq_text(irq), accept ? "accepted" : "refused"));
      if (status[STATUS_FRAME_BUSY] != accept || !status[STATUS_SCENE_VALID])
        tb_fail($sformatf("%s: STATUS 0x%02h, the start should be %s", what, status, accept ? "accepted" : "refused"));
      if (status[STATUS_FRAME_BUSY]) begin
        env.frame_start_cycle = done;
        env.wait_frame(c, env.frame_timeout(c), 0, what);
        void'(env.sb.compare(c, what));
      end else begin
        env.cycles(300);
        if (env.axi.write_log.size() != 0) tb_fail($sformatf("%s: a refused start wrote to memory", what));
      end
    end
  endtask

  // timed transfers

  // the next frame's write responses go out at the model's pace except the last, which is held
  function automatic void arm_b_hold(int unsigned bursts);
    if (env.axi.b_q.size() != 0 || env.axi.writes_out != 0)
      tb_fail($sformatf("test setup: %0d write responses pending where none was planned", env.axi.b_q.size()));
    env.axi.b_hold = 1;
    env.axi.b_release_at = -1;
    env.axi.b_free = bursts - 1;
  endfunction

  task automatic wait_last_b();
    longint deadline = env.now() + 2_000_000;
    while ((env.axi.b_free != 0 || env.axi.b_drv || env.axi.b_q.size() != 1 || env.axi.aw_q.size() != 0 ||
            env.axi.b_q[0].due > env.axi.cyc) && env.now() < deadline)
      env.cycles(1);
    env.cycles(4);
    if (env.axi.b_q.size() != 1 || env.axi.aw_q.size() != 0 || env.axi.b_free != 0)
      tb_fail($sformatf("test setup: %0d write responses and %0d bursts waiting where one response was planned",
                        env.axi.b_q.size(), env.axi.aw_q.size()));
  endtask

  // the held response is taken on the clock edge after the sample at cycle target
  task automatic release_b(longint target);
    env.axi.b_release_at = target;
    while (env.now() <= target) env.cycles(1);
    env.cycles(1);
    if (env.axi.last_b_cycle != target)
      tb_fail($sformatf("test setup: held write response taken at %0d, planned %0d", env.axi.last_b_cycle, target));
  endtask

  // cycle of the first sample at which irq_o is high
  task automatic first_irq(output longint target, input longint unsigned timeout);
    longint deadline = env.now() + longint'(timeout);
    target = -1;
    while (env.now() < deadline) begin
      @(negedge env.ctl.clk);
      #(SAMPLE_DELAY);
      if (env.ctl.irq === 1'b1) begin
        target = env.ctl.cycle;
        return;
      end
    end
    tb_fail("irq_o did not rise");
  endtask

  // cycles from the write that clears a bit to the drop of irq_o
  task automatic clear_delay(bit [31:0] bits, output int delay);
    longint done;
    env.apb.write(REG_IRQ_STATUS, bits);
    done = env.apb.done_cycle;
    delay = -1;
    for (int k = 0; k < 8; k++) begin
      @(negedge env.ctl.clk);
      #(SAMPLE_DELAY);
      if (env.ctl.irq === 1'b0) begin
        delay = int'(env.ctl.cycle - done - 1);
        break;
      end
    end
    if (delay < 0) begin
      tb_fail("irq_o did not drop after the clearing write");
      delay = 0;
    end
  endtask

  // cycles from the setup phase to the completion of a write to addr
  task automatic write_timing(bit [11:0] addr, bit [31:0] data, output int unsigned cycles);
    env.apb.write(addr, data);
    cycles = int'(env.apb.done_cycle - env.apb.setup_cycle);
  endtask

  // a write completing on the clock edge after the sample at cycle target
  task automatic write_at(bit [11:0] addr, bit [31:0] data, longint target, int unsigned wait_cycles, output longint done);
    longint setup = target - longint'(wait_cycles);
    if (env.now() >= setup) begin
      tb_fail($sformatf("test setup: write to 0x%03h planned for %0d, now %0d", addr, target, env.now()));
      done = -1;
      return;
    end
    @(negedge env.ctl.clk);
    while (env.now() < setup - 1) @(negedge env.ctl.clk);
    env.apb.write(addr, data);
    done = env.apb.done_cycle;
  endtask

  // queue_reset

  task automatic test_queue_reset();
    case_data good = get_case("CASE");
    int unsigned entry = 4;
    queued_frame f[3];
    longint released;
    int unsigned late = 0;
    if (good == null) return;
    env.mlp.reset_with_block = 1;
    prepare_queue(good, entry);

    // reset while a descriptor fetch is held on the bus
    f[0] = new_frame(good, "frame fetched in the reset");
    put(f[0], entry);
    env.axi.r_hold_id = AXI_ID_DESC;
    env.apb.write(REG_DQ_CTRL, 1);
    env.apb.write(REG_DQ_PROD, next_entry(entry));
    while (fetches_of(entry) == 0 && env.now() < 2_000_000) env.cycles(1);
    env.cycles(3);
    if (env.axi.reads_out == 0) tb_fail("test setup: no fetch in flight");
    env.reset_block(4, 0);
    env.axi.r_hold_id = -1;
    access_after_release("reset in a fetch");
    env.cycles(500);
    check_not_started(f[0], "reset in a fetch");
    env.apb.read_expect(REG_STATUS, 32'h8, '1, "STATUS after a reset in a fetch");
    if (desc_reads() != 1) tb_fail($sformatf("%0d descriptor reads after a reset in a fetch", desc_reads()));

    // reset in a queued frame with a second descriptor behind it
    prepare_queue(good, entry);
    f[1] = new_frame(good, "frame reset in the queue");
    f[2] = new_frame(good, "frame behind the reset");
    put(f[1], entry);
    put(f[2], next_entry(entry));
    env.apb.write(REG_DQ_CTRL, 1);
    env.apb.write(REG_DQ_PROD, next_entry(entry, 2));
    wait_traffic(64, 0, 400_000);
    env.reset_block(3, 1);
    released = env.now();
    access_after_release("reset in a queued frame");
    env.cycles(2000);
    check_not_started(f[2], "reset in a queued frame");
    env.apb.read_expect(REG_STATUS, 32'h8, '1, "STATUS after a reset in a queued frame");
    foreach (env.axi.write_log[i]) if (env.axi.write_log[i].cycle > released) late++;
    foreach (env.axi.read_log[i]) if (env.axi.read_log[i].cycle > released) late++;
    if (late != 0) tb_fail($sformatf("%0d bursts on AXI after the reset in a queued frame", late));

    // a clean queued frame from a new ring
    frames.delete();
    env.clear_surfaces(good);
    env.axi.clear_write_log();
    prepare_queue(good, 0);
    f[0] = new_frame(good, "frame after the resets");
    put(f[0], 0);
    watch_begin();
    env.apb.write(REG_DQ_CTRL, 1);
    env.apb.write(REG_DQ_PROD, 1);
    watch(1, irq_bit(IRQ_FRAME_DONE) | irq_bit(IRQ_QUEUE_EMPTY), 0, queue_timeout(0, 1), "queued frame after the resets");
    settle(300, irq_bit(IRQ_FRAME_DONE) | irq_bit(IRQ_QUEUE_EMPTY), "queued frame after the resets");
    void'(check_frame(f[0], "queued frame after the resets"));
    check_last_counts(f[0], "queued frame after the resets");
    check_no_stray("queued frame after the resets");
  endtask

  // the setup phase in the last release cycle, so the access phase is the first cycle out of reset
  task automatic access_after_release(string what);
    bit [31:0] data;
    bit err;
    bit [11:0] zero_regs[6] = '{REG_DQ_CTRL, REG_DQ_BASE_LO, REG_DQ_BASE_HI, REG_DQ_SIZE, REG_DQ_PROD, REG_DQ_CONS};
    longint first_sample;
    do begin
      @(negedge env.ctl.clk);
      #(SAMPLE_DELAY);
    end while (env.ctl.since_reset != 1);
    first_sample = env.ctl.cycle;
    env.apb.xfer(1'b0, REG_STATUS, 0, 4'h0, data, err);
    if (env.apb.setup_cycle != first_sample + 1)
      tb_fail($sformatf("test setup: setup phase %0d cycles after rst_ni rose, planned 2", env.apb.setup_cycle - first_sample + 1));
    if (err || data != 32'h8)
      tb_fail($sformatf("%s: STATUS read in the first cycle out of reset: 0x%08h err %0b", what, data, err));
    if (env.apb.done_cycle - env.apb.setup_cycle > 2)
      tb_fail($sformatf("%s: first access took %0d wait states", what, env.apb.done_cycle - env.apb.setup_cycle - 1));
    foreach (zero_regs[i]) env.apb.read_expect(zero_regs[i], 0, '1, {what, ": queue register after reset"});
    env.apb.read_expect(REG_IRQ_STATUS, 0, '1, {what, ": IRQ_STATUS after reset"});
    env.apb.read_expect(REG_IRQ_ENABLE, 0, '1, {what, ": IRQ_ENABLE after reset"});
  endtask

  // irq_clear_race

  // The events are ERR_AXI_WRITE from a held write response and FRAME_DONE from a frame's last
  // response. Each is set a fixed number of cycles after its response, measured on irq_o, and a
  // W1C write of the same bit is placed on that edge, one cycle early and one cycle late.
  task automatic test_irq_clear_race();
    case_data c = get_case("CASE");
    int offsets[4] = '{0, 1, -1, 0};
    int unsigned w1c_wait;
    int unsigned tiles2;
    longint set_edge, latency, done_latency;
    int irq_delay;
    if (c == null) return;
    tiles2 = 2 * c.tiles();
    env.prepare(c);
    env.clear_surfaces(c);
    env.apb.write(REG_IRQ_ENABLE, irq_bit(IRQ_ERR_AXI_WRITE));
    write_timing(REG_IRQ_STATUS, 0, w1c_wait);

    // every response held, the first five carry errors
    env.axi.arm_errors();
    for (int k = 0; k < 5; k++) env.axi.wr_resp_at[k] = (k % 2) ? AXI_RESP_DECERR : AXI_RESP_SLVERR;
    arm_b_hold(1);
    env.start_frame();

    wait_held_b();
    release_b(env.now() + 6);
    first_irq(set_edge, 2000);
    clear_delay(irq_bit(IRQ_ERR_AXI_WRITE), irq_delay);
    latency = set_edge - 1 - irq_delay - env.axi.last_b_cycle;
    $display("ERR_AXI_WRITE set %0d cycles after its write response, irq_o %0d cycles behind IRQ_STATUS, W1C write %0d cycles",
             latency, irq_delay, w1c_wait);
    foreach (offsets[k]) begin
      wait_held_b();
      if (env.axi.b_q[0].resp == AXI_RESP_OKAY) tb_fail("test setup: held write response is OKAY");
      race_once(irq_bit(IRQ_ERR_AXI_WRITE), latency, offsets[k], w1c_wait,
                $sformatf("W1C of ERR_AXI_WRITE %0d cycles from its event", offsets[k]));
    end

    // the rest of the frame, its last response timed for FRAME_DONE
    env.apb.write(REG_IRQ_ENABLE, irq_bit(IRQ_FRAME_DONE));
    env.axi.b_free = tiles2 - 1 - env.axi.b_count;
    wait_last_b();
    release_b(env.now() + 6);
    first_irq(set_edge, 2000);
    clear_delay(irq_bit(IRQ_FRAME_DONE), irq_delay);
    done_latency = set_edge - 1 - irq_delay - env.axi.last_b_cycle;
    $display("FRAME_DONE set %0d cycles after the last write response", done_latency);
    env.apb.read_expect(REG_IRQ_STATUS, 0, '1, "frame with held write responses");
    void'(env.sb.compare(c, "frame with held write responses"));
    env.check_idle_after("frame with held write responses");

    foreach (offsets[k]) begin
      string what = $sformatf("W1C of FRAME_DONE %0d cycles from its event", offsets[k]);
      env.clear_surfaces(c);
      env.axi.arm_errors();
      arm_b_hold(tiles2);
      env.start_frame();
      wait_last_b();
      race_once(irq_bit(IRQ_FRAME_DONE), done_latency, offsets[k], w1c_wait, what);
      void'(env.sb.compare(c, what));
      env.check_idle_after(what);
    end
    env.axi.b_hold = 0;
  endtask

  task automatic wait_held_b();
    longint deadline = env.now() + 2_000_000;
    while ((env.axi.b_q.size() == 0 || env.axi.b_drv || env.axi.b_q[0].due > env.axi.cyc) && env.now() < deadline)
      env.cycles(1);
    env.cycles(2);
    if (env.axi.b_q.size() == 0) tb_fail("test setup: no write response to hold");
  endtask

  task automatic race_once(bit [31:0] bits, longint latency, int offset, int unsigned w1c_wait, string what);
    longint b_edge, write_edge, done;
    bit [31:0] irq;
    bit went_high = 0, dropped = 0;
    b_edge = env.now() + 8 + w1c_wait;
    write_edge = b_edge + latency + offset;
    env.axi.b_release_at = b_edge;
    write_at(REG_IRQ_STATUS, bits, write_edge, w1c_wait, done);
    for (int k = 0; k < 6; k++) begin
      @(negedge env.ctl.clk);
      #(SAMPLE_DELAY);
      if (env.ctl.irq === 1'b1) went_high = 1;
      else if (went_high) dropped = 1;
    end
    if (env.axi.last_b_cycle != b_edge || done != write_edge)
      tb_fail($sformatf("%s: test setup missed its timing, response at %0d (planned %0d), write at %0d (planned %0d)",
                        what, env.axi.last_b_cycle, b_edge, done, write_edge));
    env.apb.read(REG_IRQ_STATUS, irq);
    if ((irq & bits) != ((offset <= 0) ? bits : 0))
      tb_fail($sformatf("%s: IRQ_STATUS %s, expected the bit %s", what, irq_text(irq), (offset <= 0) ? "set" : "cleared"));
    if (offset <= 0 && (!went_high || dropped))
      tb_fail($sformatf("%s: irq_o %s after the event", what, went_high ? "dropped" : "stayed low"));
    $display("%s: IRQ_STATUS %s", what, irq_text(irq));
    if (irq != 0) env.apb.write(REG_IRQ_STATUS, irq);
  endtask

  // resp_codes

  task automatic test_resp_codes();
    case_data c = get_case("CASE");
    bit [1:0] codes[2] = '{AXI_RESP_DECERR, AXI_RESP_EXOKAY};
    string names[2] = '{"DECERR", "EXOKAY"};
    bit [31:0] irq, status;
    if (c == null) return;
    env.axi.set_timing("quick");
    env.load_scene_image(c);
    env.write_case_regs(c);
    env.apb.write(REG_IRQ_ENABLE, irq_bit(IRQ_SCENE_DONE));

    foreach (codes[i]) begin
      string what = $sformatf("scene load with %s", names[i]);
      env.axi.arm_errors();
      env.axi.rd_resp_at[100 + 700 * i] = codes[i];
      env.apb.write(REG_CTRL, 32'h2);
      env.wait_irq(irq_bit(IRQ_SCENE_DONE), 400_000, what, irq);
      env.read_status(status);
      if (status[STATUS_SCENE_VALID] || status[STATUS_SCENE_LOADING] || status[STATUS_LOAD_PENDING])
        tb_fail($sformatf("%s: STATUS 0x%02h", what, status));
      env.expect_irq(irq_bit(IRQ_SCENE_DONE) | irq_bit(IRQ_ERR_AXI_READ), what);
      if (env.axi.rd_errors_sent != 1) tb_fail($sformatf("test setup: %0d read errors sent, 1 planned", env.axi.rd_errors_sent));
      if (env.axi.reads_out != 0) tb_fail($sformatf("%s: reads outstanding at the end of the load", what));
    end

    env.axi.arm_errors();
    env.scene_load();
    foreach (codes[i]) begin
      string what = $sformatf("frame with %s write responses", names[i]);
      env.axi.arm_errors();
      env.axi.wr_resp_at[1 + 4 * i] = codes[i];
      env.axi.wr_resp_at[2 * c.tiles() - 1] = codes[i];
      env.render(c, what, 0, irq_bit(IRQ_ERR_AXI_WRITE));
      if (env.axi.wr_errors_sent != 2) tb_fail($sformatf("test setup: %0d write errors sent, 2 planned", env.axi.wr_errors_sent));
    end
    env.axi.arm_errors();
    env.render(c, "frame after the response codes");
  endtask

endclass
