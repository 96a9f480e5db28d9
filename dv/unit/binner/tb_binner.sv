module tb_binner;

  import ftb_pkg::*;
  import binner_ref_pkg::*;

  parameter int unsigned NumBins = NUM_BINS;
  parameter int unsigned BinDepth = BIN_DEPTH;
  parameter int unsigned AgeLimit = AGE_LIMIT;
  parameter int unsigned RandomCycles = 400_000;

  localparam int unsigned LatencyMax = 4;
  localparam int unsigned PerfDelayMax = 8;
  localparam int unsigned ErrorLimit = 20;
  localparam longint CycleLimit = 3_000_000;
  localparam int unsigned CountW = $clog2(BinDepth + 1);
  localparam longint Never = 64'sh3FFF_FFFF_FFFF_FFFF;

  // an early close needs the drain down to its last two reads, two reads in flight and the
  // 4-entry output buffer, and it waits behind at most one stale opening-order entry a cycle
  localparam int unsigned EarlyHeldMax = 8;
  localparam int unsigned OutBuffer = 4;
  localparam int unsigned EarlyOpenMin = 3;
  localparam int unsigned EarlyWaitMax = NumBins + AgeLimit / BinDepth + 2;

  typedef enum int {
    BRICKS_ONE,
    BRICKS_ALL,
    BRICKS_ROUND,
    BRICKS_HOT,
    BRICKS_MARCH
  } brick_mode_e;

  logic clk;
  logic rst_n;
  logic in_valid;
  logic in_ready;
  sample_t in_sample;
  logic out_valid;
  logic out_ready;
  sample_t out_sample;
  logic idle;
  logic perf_full;
  logic perf_aged;
  logic perf_early;
  logic [CountW-1:0] perf_aged_count;

  ftb_binner #(
      .NumBins (NumBins),
      .BinDepth(BinDepth),
      .AgeLimit(AgeLimit)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .in_valid_i       (in_valid),
      .in_ready_o       (in_ready),
      .in_i             (in_sample),
      .out_valid_o      (out_valid),
      .out_ready_i      (out_ready),
      .out_o            (out_sample),
      .idle_o           (idle),
      .perf_full_o      (perf_full),
      .perf_aged_o      (perf_aged),
      .perf_early_o     (perf_early),
      .perf_aged_count_o(perf_aged_count)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  binner_ref model;
  string test_name;
  int errors = 0;
  longint cycle = 0;
  longint last_progress = 0;

  function automatic void fail(string what);
    errors++;
    if (errors <= ErrorLimit) $error("%s cycle %0d: %s", test_name, cycle, what);
  endfunction

  // every sample sent, by its delta field {epoch, serial}
  typedef struct {
    int brick;
    int slot;
    int unsigned epoch;
    bit pinned;
    longint taken;
    longint sent;
    binner_bin bin;
    int position;
  } sample_note_t;

  sample_note_t notes[int unsigned];
  int unsigned serial = 0;
  int unsigned epoch = 0;

  // source
  bit offer_valid = 0;
  sample_t offer;
  longint last_taken = -1;
  bit gen_on = 0;
  int gen_left = 0;
  int valid_percent = 100;
  brick_mode_e brick_mode = BRICKS_ALL;
  int one_brick = 0;
  int hot_bricks[$];
  int round_next = 0;
  bit tie_slots = 1;
  logic [FIX_W-1:0] next_t[NUM_SLOTS];
  int march_slots[$];
  int march_brick[NUM_SLOTS];

  // sink
  int ready_percent = 100;
  int burst_off_min = 0;
  int burst_off_max = 0;
  int burst_on_min = 0;
  int burst_on_max = 0;
  int burst_left = 0;
  bit burst_off = 0;

  // reset
  int reset_left = 0;
  int reset_seen = 0;

  // scoreboard state
  longint held = 0;
  bit last_stalled = 0;
  bit last_fire_mid_bin = 0;
  binner_bin last_bin = null;
  longint ready_since = Never;
  logic last_ready = 1'b0;
  int perf_delay = -1;
  typedef struct {
    longint close_cycle;
    int count;
    int unsigned number;
  } close_note_t;
  close_note_t perf_wait[3][$];
  longint perf_strobes[3] = '{0, 0, 0};
  longint perf_dropped[3] = '{0, 0, 0};
  logic [FIX_W-1:0] slot_t_out[NUM_SLOTS];
  bit slot_t_seen[NUM_SLOTS];
  logic [FIX_W-1:0] bin_t_out[int];

  // early close
  logic early;
  int starved = 0;

  assign early = dut.early_close;

  // statistics
  longint taken_count = 0;
  longint sent_count = 0;
  longint dropped_count = 0;
  longint stall_cycles = 0;
  longint stalls_on_aging = 0;
  longint latency_checks = 0;
  longint latency_worst = 0;
  longint switch_worst = 0;
  longint switch_checks = 0;
  longint resets_with_data = 0;

  function automatic int close_kind_index(close_kind_e kind);
    case (kind)
      CLOSE_FULL: return 0;
      CLOSE_AGED: return 1;
      default: return 2;
    endcase
  endfunction

  function automatic string kind_name(close_kind_e kind);
    case (kind)
      CLOSE_FULL: return "full";
      CLOSE_AGED: return "by age";
      default: return "early";
    endcase
  endfunction

  function automatic string describe(sample_t s);
    int unsigned key = int'(s.delta);
    sample_note_t note;
    if (!notes.exists(key)) return $sformatf("a sample the testbench never sent (delta %h)", s.delta);
    note = notes[key];
    if (note.epoch != epoch) begin
      return $sformatf("serial %0d of brick %0d, from before a reset", key & 20'hFFFFF, note.brick);
    end
    if (note.taken < 0) return $sformatf("serial %0d of brick %0d, never taken at the input", key & 20'hFFFFF, note.brick);
    if (note.sent >= 0) return $sformatf("serial %0d, already sent in cycle %0d", key & 20'hFFFFF, note.sent);
    if (note.bin.close_cycle < 0) begin
      return $sformatf("serial %0d, taken in cycle %0d into bin %0d of brick %0d, which is still open",
                       key & 20'hFFFFF, note.taken, note.bin.number, note.brick);
    end
    return $sformatf("serial %0d, taken in cycle %0d as sample %0d of bin %0d (brick %0d, closed %s in cycle %0d)",
                     key & 20'hFFFFF, note.taken, note.position, note.bin.number, note.brick,
                     kind_name(note.bin.kind), note.bin.close_cycle);
  endfunction

  // stimulus

  function automatic logic [2:0][FIX_W-1:0] position_in(int brick);
    logic [2:0][FIX_W-1:0] pos;
    for (int axis = 0; axis < 3; axis++) begin
      pos[axis] = {2'((brick >> (2 * axis)) & 3), 22'($urandom)};
    end
    return pos;
  endfunction

  function automatic sample_t make_sample(int brick, int slot);
    sample_t s;
    int unsigned key;
    if (serial >= (1 << 20)) $fatal(1, "tb_binner: sample serials used up");
    s.slot  = SLOT_W'(slot);
    s.idx   = IDX_W'($urandom);
    s.head  = 1'($urandom);
    s.pos   = position_in(brick);
    s.t     = next_t[slot];
    s.delta = {4'(epoch), 20'(serial)};
    next_t[slot] += FIX_W'($urandom_range(64, 1));
    key = int'(s.delta);
    notes[key] = '{brick: brick, slot: slot, epoch: epoch, pinned: slot % NUM_BRICKS == brick, taken: -1, sent: -1,
                   bin: null, position: -1};
    serial++;
    return s;
  endfunction

  function automatic int slot_for(int brick);
    if (tie_slots) return brick + NUM_BRICKS * $urandom_range(NUM_SLOTS / NUM_BRICKS - 1);
    return $urandom_range(NUM_SLOTS - 1);
  endfunction

  function automatic sample_t next_generated();
    int brick;
    case (brick_mode)
      BRICKS_ONE: brick = one_brick;
      BRICKS_ROUND: begin
        brick = round_next % NUM_BRICKS;
        round_next++;
      end
      BRICKS_HOT: begin
        if ($urandom_range(99) < 80) brick = hot_bricks[$urandom_range(hot_bricks.size() - 1)];
        else brick = $urandom_range(NUM_BRICKS - 1);
      end
      BRICKS_MARCH: begin
        int slot = march_slots[$urandom_range(march_slots.size() - 1)];
        brick = march_brick[slot];
        if ($urandom_range(7) == 0) begin
          int axis = $urandom_range(2);
          int coord = (brick >> (2 * axis)) & 3;
          coord = ($urandom_range(1) && coord < 3) ? coord + 1 : ((coord > 0) ? coord - 1 : 1);
          march_brick[slot] = (brick & ~(3 << (2 * axis))) | (coord << (2 * axis));
        end
        return make_sample(brick, slot);
      end
      default: brick = $urandom_range(NUM_BRICKS - 1);
    endcase
    return make_sample(brick, slot_for(brick));
  endfunction

  function automatic sample_t junk();
    sample_t s;
    s.slot  = SLOT_W'($urandom);
    s.idx   = IDX_W'($urandom);
    s.head  = 1'($urandom);
    s.pos   = position_in($urandom_range(NUM_BRICKS - 1));
    s.t     = FIX_W'($urandom);
    s.delta = FIX_W'($urandom);
    return s;
  endfunction

  task automatic drive_source();
    if (!offer_valid && gen_on && gen_left > 0 && $urandom_range(99) < valid_percent) begin
      offer = next_generated();
      offer_valid = 1;
      gen_left--;
    end
    in_valid  = offer_valid && rst_n;
    in_sample = in_valid ? offer : junk();
  endtask

  task automatic drive_sink();
    if (burst_off_max > 0) begin
      if (burst_left == 0) begin
        burst_off  = !burst_off;
        burst_left = burst_off ? $urandom_range(burst_off_max, burst_off_min)
                               : $urandom_range(burst_on_max, burst_on_min);
      end
      burst_left--;
      out_ready = !burst_off && ($urandom_range(99) < ready_percent);
    end else begin
      out_ready = $urandom_range(99) < ready_percent;
    end
  endtask

  // checks, once a cycle before the clock edge

  task automatic reset_scoreboard();
    model.clear();
    foreach (perf_wait[kind]) begin
      perf_dropped[kind] += perf_wait[kind].size();
      perf_wait[kind].delete();
    end
    bin_t_out.delete();
    held = 0;
    last_stalled = 0;
    last_fire_mid_bin = 0;
    last_bin = null;
    offer_valid = 0;
  endtask

  task automatic check_output(bit out_fire);
    binner_bin bin = null;
    if (out_valid) begin
      if (model.drain_queue.size() == 0) begin
        fail($sformatf("out_valid_o with no closed bin waiting, out_o is %s", describe(out_sample)));
        $fatal(1, "tb_binner: output out of step with the reference");
      end
      bin = model.drain_queue[0];
      if (out_sample !== model.head_sample()) begin
        fail($sformatf("out_o is %s with head %b, expected %s with head %b", describe(out_sample),
                       out_sample.head, describe(model.head_sample()), model.head_sample().head));
        $fatal(1, "tb_binner: output out of step with the reference");
      end
      if (bin.sent == 0 && bin.first_shown < 0) begin
        longint start = (bin.close_cycle > model.last_bin_done) ? bin.close_cycle : model.last_bin_done;
        bin.first_shown = cycle;
        if (bin.close_cycle >= model.last_bin_done) begin
          if (ready_since <= bin.close_cycle) latency_checks++;
          if (cycle - bin.close_cycle > latency_worst) latency_worst = cycle - bin.close_cycle;
        end else begin
          if (ready_since <= bin.close_cycle) switch_checks++;
          if (cycle - start > switch_worst) switch_worst = cycle - start;
        end
      end
    end else begin
      if (last_stalled) fail("out_valid_o fell before its sample was taken");
      if (last_fire_mid_bin) begin
        fail($sformatf("gap inside bin %0d: no sample presented after sample %0d was taken",
                       model.drain_queue[0].number, model.drain_queue[0].sent - 1));
      end
    end
    // Rule 5 is read as no gap inside a bin once its first sample is out. Increasing t is checked
    // per slot inside each bin, and across bins only for samples in brick slot % 64, because a ray's
    // samples in different bricks leave in close order.
    last_stalled = out_valid && !out_ready;
    last_fire_mid_bin = 0;
    if (out_fire) begin
      int unsigned key = int'(out_sample.delta);
      int slot = int'(out_sample.slot);
      if (bin != last_bin) bin_t_out.delete();
      last_bin = bin;
      if (bin_t_out.exists(slot) && out_sample.t <= bin_t_out[slot]) begin
        fail($sformatf("slot %0d leaves bin %0d with t %h after t %h", slot, bin.number, out_sample.t,
                       bin_t_out[slot]));
      end
      bin_t_out[slot] = out_sample.t;
      if (notes[key].pinned) begin
        if (slot_t_seen[slot] && out_sample.t <= slot_t_out[slot]) begin
          fail($sformatf("slot %0d leaves with t %h after t %h", slot, out_sample.t, slot_t_out[slot]));
        end
        slot_t_seen[slot] = 1;
        slot_t_out[slot]  = out_sample.t;
      end
      notes[key].sent = cycle;
      sent_count++;
      model.take_head(cycle);
      last_fire_mid_bin = model.drain_queue.size() > 0 && model.drain_queue[0] == bin;
    end
  endtask

  // Rule 5 is read as one sample a cycle across bins as well: with out_ready_i high since its close,
  // a bin's first sample follows the previous bin's last at once, or within the rule 7 bound.
  task automatic check_deadline();
    binner_bin bin;
    longint deadline;
    if (model.drain_queue.size() == 0) return;
    bin = model.drain_queue[0];
    if (bin.first_shown >= 0 || bin.late_reported) return;
    deadline = bin.close_cycle + LatencyMax;
    if (model.last_bin_done + 1 > deadline) deadline = model.last_bin_done + 1;
    if (cycle >= deadline && ready_since <= bin.close_cycle) begin
      bin.late_reported = 1;
      if (deadline == bin.close_cycle + LatencyMax) begin
        fail($sformatf("bin %0d (brick %0d) closed %s in cycle %0d, nothing presented by cycle %0d",
                       bin.number, bin.brick, kind_name(bin.kind),
                       bin.close_cycle, cycle));
      end else begin
        fail($sformatf("bin %0d closed in cycle %0d, not presented right after bin ended in cycle %0d",
                       bin.number, bin.close_cycle, model.last_bin_done));
      end
    end
  endtask

  // A drained bin is read as free from the cycle after its last sample left the output, and not
  // before, so in_ready_o is checked both ways.
  task automatic check_input();
    int brick;
    if (!in_valid || in_ready) return;
    stall_cycles++;
    brick = brick_of(in_sample);
    if (model.brick_bin[brick] != null && cycle - model.brick_bin[brick].open_cycle >= AgeLimit) begin
      stalls_on_aging++;
    end
    if (early === 1'b1 && model.open_bins.size() > 0 && model.open_bins[0] == model.brick_bin[brick]
        && model.free_bins() <= 0) begin
      return;
    end
    if (!model.stall_allowed(in_sample, cycle)) begin
      if (model.joinable(brick, cycle)) begin
        fail($sformatf("in_ready_o low for brick %0d, whose bin %0d opened in cycle %0d is open",
                       brick, model.brick_bin[brick].number, model.brick_bin[brick].open_cycle));
      end else begin
        fail($sformatf("in_ready_o low for brick %0d with %0d bins free", brick, model.free_bins()));
      end
    end
  endtask

  // The binner chooses the cycle of an early close, so it is read from the design and checked
  // against the rule: the oldest open bin, past the opening-order delay and not yet due, the
  // output ready in the previous cycle and little left to drain. A bin waiting longer than the
  // stale entries allow while nothing drains and the output is ready is a missed close.
  task automatic check_early();
    binner_bin oldest = (model.open_bins.size() > 0) ? model.open_bins[0] : null;
    if (early === 1'b1) begin
      if (oldest == null) begin
        fail("early close with no bin open");
      end else if (cycle - oldest.open_cycle >= AgeLimit) begin
        fail($sformatf("early close of bin %0d, which is due by age", oldest.number));
      end else if (cycle - oldest.open_cycle < EarlyOpenMin) begin
        fail($sformatf("early close of bin %0d %0d cycles after its opening", oldest.number,
                       cycle - oldest.open_cycle));
      end
      if (!last_ready) fail("early close after a cycle with out_ready_i low");
      if (model.closed_held() > EarlyHeldMax) begin
        fail($sformatf("early close with %0d samples of closed bins still to leave", model.closed_held()));
      end
    end else if (early !== 1'b0) begin
      fail("early close unknown");
    end
    if (early !== 1'b1 && oldest != null && cycle - oldest.open_cycle >= EarlyOpenMin
        && cycle - oldest.open_cycle < AgeLimit && model.drain_queue.size() == 0 && last_ready) begin
      starved++;
      if (starved == EarlyWaitMax) begin
        fail($sformatf("bin %0d still open after %0d cycles with nothing to drain and the output ready",
                       oldest.number, starved));
      end
    end else begin
      starved = 0;
    end
  endtask

  task automatic note_taken(binner_bin bin);
    int unsigned key = int'(in_sample.delta);
    notes[key].taken = cycle;
    notes[key].bin = bin;
    notes[key].position = bin.samples.size() - 1;
    taken_count++;
    last_taken = cycle;
    offer_valid = 0;
  endtask

  // The three strobes are held to one delay after the close, learned from the first strobe seen.
  // The sample count is given with an age close and with an early close.
  task automatic check_perf();
    logic strobe[3];
    string names[3] = '{"perf_full_o", "perf_aged_o", "perf_early_o"};
    strobe[0] = perf_full;
    strobe[1] = perf_aged;
    strobe[2] = perf_early;
    foreach (model.closed_now[i]) begin
      binner_bin bin = model.closed_now[i];
      perf_wait[close_kind_index(bin.kind)].push_back('{close_cycle: cycle, count: bin.samples.size(),
                                                         number: bin.number});
    end
    for (int kind = 0; kind < 3; kind++) begin
      string name = names[kind];
      int window;
      if (strobe[kind] === 1'b1) begin
        perf_strobes[kind]++;
        if (perf_wait[kind].size() == 0) begin
          fail($sformatf("%s with no bin of that kind closed", name));
        end else begin
          close_note_t note = perf_wait[kind].pop_front();
          longint delay = cycle - note.close_cycle;
          if (perf_delay < 0 && delay <= PerfDelayMax) begin
            perf_delay = int'(delay);
          end else if (delay != perf_delay) begin
            fail($sformatf("%s for bin %0d closed in cycle %0d came %0d cycles later, earlier strobes %0d",
                           name, note.number, note.close_cycle, delay, perf_delay));
          end
          if (kind != 0 && int'(perf_aged_count) != note.count) begin
            fail($sformatf("perf_aged_count_o %0d for bin %0d, which held %0d", perf_aged_count,
                           note.number, note.count));
          end
        end
      end else if (strobe[kind] !== 1'b0) begin
        fail($sformatf("%s unknown", name));
      end
      window = (perf_delay < 0) ? PerfDelayMax : perf_delay;
      while (perf_wait[kind].size() > 0 && cycle - perf_wait[kind][0].close_cycle >= window) begin
        close_note_t note = perf_wait[kind].pop_front();
        fail($sformatf("no %s for bin %0d closed in cycle %0d", name, note.number, note.close_cycle));
      end
    end
  endtask

  task automatic observe();
    bit in_fire;
    bit out_fire;
    binner_bin bin;
    if (!rst_n) begin
      reset_seen++;
      if (reset_seen > 1 && out_valid !== 1'b0) fail("out_valid_o high in reset");
      if (reset_seen == 1 && model.held() > 0) begin
        resets_with_data++;
        dropped_count += model.held();
      end
      reset_scoreboard();
      last_ready = 1'b0;
      starved = 0;
      ready_since = Never;
      return;
    end
    reset_seen = 0;
    if ($isunknown({in_ready, out_valid, idle, perf_full, perf_aged, perf_early})) fail("control output unknown");
    in_fire  = in_valid && in_ready;
    out_fire = out_valid && out_ready;
    check_input();
    check_output(out_fire);
    check_deadline();
    if (idle !== (held == 0)) begin
      fail($sformatf("idle_o is %b with %0d samples held", idle, held));
    end
    held += in_fire;
    held -= out_fire;

    if (in_fire && !model.joinable(brick_of(in_sample), cycle) && model.free_bins() <= 0) begin
      fail($sformatf("sample of brick %0d opened a bin while all %0d were in use", brick_of(in_sample),
                     NumBins));
    end
    check_early();
    bin = model.step(cycle, in_fire, in_sample, early === 1'b1);
    if (in_fire) note_taken(bin);
    check_perf();
    if (out_ready && !last_ready) ready_since = cycle;
    if (!out_ready) ready_since = Never;
    last_ready = out_ready;
  endtask

  task automatic step();
    @(negedge clk);
    if (reset_left > 0) begin
      rst_n = 1'b0;
      reset_left--;
    end else begin
      rst_n = 1'b1;
    end
    drive_sink();
    drive_source();
    #4;
    observe();
    if (!rst_n || (in_valid && in_ready) || (out_valid && out_ready) || (model.empty() && !offer_valid)) begin
      last_progress = cycle;
    end
    cycle++;
    if (cycle >= CycleLimit || cycle - last_progress > work_limit()) begin
      $error("tb_binner: watchdog in %s, cycle %0d, no handshake since cycle %0d with %0d samples held",
             test_name, cycle, last_progress, model.held());
      $finish;
    end
  endtask

  // test helpers

  task automatic steps(longint count);
    repeat (count) step();
  endtask

  task automatic apply_reset(int length);
    reset_left = length;
    while (reset_left > 0) step();
    epoch = (epoch + 1) % 16;
    step();
  endtask

  function automatic longint work_limit();
    return 4 * longint'(AgeLimit) + 4 * longint'(NumBins) * (BinDepth + 8) + 1000;
  endfunction

  task automatic generate_samples(int count);
    gen_left = count;
    gen_on = 1;
    while (gen_left > 0 || offer_valid) step();
    gen_on = 0;
  endtask

  task automatic send(int brick, int slot = -1);
    longint start = cycle;
    offer = make_sample(brick, (slot < 0) ? slot_for(brick) : slot);
    offer_valid = 1;
    while (offer_valid) begin
      if (cycle - start > work_limit()) begin
        fail($sformatf("watchdog: sample of brick %0d offered in cycle %0d not taken", brick, start));
        $fatal(1, "tb_binner: %s hung", test_name);
      end
      step();
    end
  endtask

  task automatic send_at(longint when, int brick);
    if (cycle > when) $fatal(1, "tb_binner: %s asked for cycle %0d in cycle %0d", test_name, when, cycle);
    while (cycle < when) step();
    send(brick);
    if (last_taken != when) begin
      fail($sformatf("sample of brick %0d meant for cycle %0d taken in cycle %0d", brick, when, last_taken));
    end
  endtask

  task automatic sink_steady(int percent);
    ready_percent = percent;
    burst_off_max = 0;
  endtask

  task automatic drain();
    longint start = cycle;
    gen_on = 0;
    sink_steady(100);
    while (!model.empty() || offer_valid || perf_wait[0].size() > 0 || perf_wait[1].size() > 0
           || perf_wait[2].size() > 0) begin
      if (cycle - start > work_limit()) begin
        fail($sformatf("watchdog: drain did not finish, %0d samples held", model.held()));
        $fatal(1, "tb_binner: %s hung", test_name);
      end
      step();
    end
    steps(PerfDelayMax + 2);
  endtask

  function automatic void expect_reached(bit reached, string what);
    if (!reached) fail($sformatf("case not reached: %s", what));
  endfunction

  function automatic void shuffle_bricks(ref int bricks[$]);
    bricks.delete();
    for (int b = 0; b < NUM_BRICKS; b++) bricks.push_back(b);
    bricks.shuffle();
  endfunction

  function automatic binner_bin bin_of(sample_t s);
    return notes[int'(s.delta)].bin;
  endfunction

  // tests

  task automatic test_one_brick();
    int brick = $urandom_range(NUM_BRICKS - 1);
    tie_slots = 1;
    brick_mode = BRICKS_ONE;
    one_brick = brick;

    // full rate in and out
    sink_steady(100);
    valid_percent = 100;
    generate_samples(3 * NumBins * BinDepth);

    // output stopped until the brick holds every bin
    sink_steady(0);
    gen_left = NumBins * BinDepth + 1;
    gen_on = 1;
    steps(NumBins * BinDepth + 2 * AgeLimit);
    expect_reached(model.in_use() == NumBins && model.open_bins.size() == 0, "one brick in every bin");

    // random gaps on both sides
    sink_steady(60);
    valid_percent = 70;
    gen_left += 4 * NumBins * BinDepth;
    generate_samples(gen_left);
    drain();
  endtask

  task automatic test_many_bricks();
    int bricks[$];
    tie_slots = 1;

    // every brick in turn, one sample a cycle, with the output stopped for long spells so
    // that bins age
    ready_percent = 100;
    burst_off_min = AgeLimit;
    burst_off_max = 2 * AgeLimit;
    burst_on_min = BinDepth;
    burst_on_max = 4 * BinDepth;
    burst_left = 0;
    burst_off = 0;
    valid_percent = 100;
    brick_mode = BRICKS_ROUND;
    round_next = 0;
    generate_samples(2 * NUM_BRICKS * BinDepth);
    expect_reached(model.closes_aged > 0, "bins closed by age");

    // every brick at random, gaps on both sides
    sink_steady(80);
    valid_percent = 80;
    brick_mode = BRICKS_ALL;
    generate_samples(2 * NUM_BRICKS * BinDepth);
    drain();

    // one sample into each brick, so every brick opens a bin
    shuffle_bricks(bricks);
    foreach (bricks[i]) send(bricks[i]);
    expect_reached(model.peak_in_use >= ((NumBins < NUM_BRICKS) ? NumBins : NUM_BRICKS),
                   "a bin open for each brick");
    drain();
  endtask

  task automatic test_every_bin_full();
    int bricks[$];
    int full_before;
    longint stalls_before;
    tie_slots = 1;
    shuffle_bricks(bricks);
    full_before = model.closes_full;
    sink_steady(0);
    for (int bin = 0; bin < NumBins; bin++) begin
      for (int k = 0; k < BinDepth; k++) send(bricks[bin % NUM_BRICKS]);
    end
    expect_reached(model.in_use() == NumBins && model.open_bins.size() == 0, "every bin full");

    // a new sample has no bin, and nothing may age while all are closed
    stalls_before = stall_cycles;
    offer = make_sample(bricks[0], slot_for(bricks[0]));
    offer_valid = 1;
    steps(2 * AgeLimit);
    expect_reached(stall_cycles - stalls_before == 2 * AgeLimit, "insert stalled while every bin is full");
    drain();
    expect_reached(model.closes_full - full_before >= NumBins, "every bin closed full");
  endtask

  task automatic test_age_exact();
    int brick = $urandom_range(NUM_BRICKS - 1);
    longint c0;
    binner_bin bin;
    tie_slots = 1;

    // output stopped, so that no bin closes early
    sink_steady(0);

    // a lone sample, then the brick again in its bin's last cycle and in the age cycle
    c0 = cycle + 3;
    send_at(c0, brick);
    bin = model.brick_bin[brick];
    send_at(c0 + AgeLimit - 1, brick);
    send_at(c0 + AgeLimit, brick);
    expect_reached(bin.close_cycle == c0 + AgeLimit && bin.kind == CLOSE_AGED && bin.samples.size() == 2,
                   "bin closed by age at c0 + AgeLimit holding two samples");

    // the second bin holds one sample and closes by age behind the first
    bin = model.brick_bin[brick];
    while (cycle <= c0 + 2 * AgeLimit) step();
    expect_reached(bin.close_cycle == c0 + 2 * AgeLimit, "second bin closed by age");

    // a lone bin in an empty binner is shown without the output ready
    drain();
    sink_steady(0);
    c0 = cycle + 2;
    send_at(c0, brick);
    bin = model.brick_bin[brick];
    while (cycle <= c0 + AgeLimit + LatencyMax + 1) step();
    expect_reached(bin.close_cycle == c0 + AgeLimit && bin.kind == CLOSE_AGED, "lone bin closed by age");
    if (bin.first_shown < 0 || bin.first_shown > bin.close_cycle + LatencyMax) begin
      fail($sformatf("lone bin closed in cycle %0d first shown in cycle %0d", bin.close_cycle, bin.first_shown));
    end
    drain();
    sink_steady(0);

    // the same with the brick's other samples spread over the bin's life
    brick = (brick + 1 + $urandom_range(NUM_BRICKS - 2)) % NUM_BRICKS;
    c0 = cycle + 2;
    send_at(c0, brick);
    bin = model.brick_bin[brick];
    for (int k = 1; k < BinDepth - 2; k++) send_at(c0 + k * (AgeLimit - 1) / (BinDepth - 2), brick);
    send_at(c0 + AgeLimit - 1, brick);
    send_at(c0 + AgeLimit, brick);
    expect_reached(bin.close_cycle == c0 + AgeLimit && bin.kind == CLOSE_AGED, "spread bin closed by age");
    drain();
    expect_reached(model.joins_at_last_cycle >= 2 && model.opens_at_age >= 2, "joins and opens at the age boundary");
  endtask

  // bins opened in consecutive cycles, a run of them filled between two that must age on time
  task automatic test_opening_order();
    int bricks[$];
    int runs[$];
    int most = (NumBins - 3 < (AgeLimit - 2 * BinDepth) / BinDepth) ? NumBins - 3 : (AgeLimit - 2 * BinDepth) / BinDepth;
    tie_slots = 1;
    for (int filled = 1; filled <= most; filled = (filled < 2) ? filled + 1 : ((filled < most) ? most : most + 1)) begin
      runs.push_back(filled);
    end
    foreach (runs[r]) begin
      longint c0;
      binner_bin first;
      binner_bin last;
      int filled = runs[r];
      shuffle_bricks(bricks);
      drain();
      steps($urandom_range(2 * AgeLimit));

      // the output is stopped, so that no bin closes early, and the last brick opens a new
      // bin in its age cycle only where a bin is left for it
      sink_steady(0);
      c0 = cycle + 2;
      for (int k = 0; k <= filled + 1; k++) send_at(c0 + k, bricks[k]);
      first = model.brick_bin[bricks[0]];
      last = model.brick_bin[bricks[filled + 1]];
      for (int k = 1; k <= filled; k++) begin
        repeat (BinDepth - 1) send(bricks[k]);
      end
      send_at(c0 + AgeLimit - 1, bricks[0]);
      send_at(c0 + AgeLimit, bricks[0]);
      send_at(c0 + filled + AgeLimit, bricks[filled + 1]);
      if (filled + 4 <= NumBins) send_at(c0 + filled + 1 + AgeLimit, bricks[filled + 1]);
      else while (cycle <= c0 + filled + 1 + AgeLimit) step();
      expect_reached(first.kind == CLOSE_AGED && first.close_cycle == c0 + AgeLimit && first.samples.size() == 2,
                     "first bin aged on time");
      expect_reached(last.kind == CLOSE_AGED && last.close_cycle == c0 + filled + 1 + AgeLimit
                     && last.samples.size() == 2, "bin behind filled bins aged on time");
    end
    drain();
  endtask

  task automatic test_backpressure();
    int bricks[$];
    tie_slots = 1;
    shuffle_bricks(bricks);
    hot_bricks = bricks[0:2];
    brick_mode = BRICKS_HOT;
    valid_percent = 90;
    ready_percent = 70;
    burst_off_min = 2 * AgeLimit;
    burst_off_max = 4 * AgeLimit;
    burst_on_min = 20;
    burst_on_max = 4 * BinDepth;
    burst_left = 0;
    burst_off = 0;
    gen_left = 1 << 30;
    gen_on = 1;
    steps(8 * (3 * AgeLimit + 2 * BinDepth));
    gen_on = 0;
    expect_reached(model.peak_in_use >= NumBins, "every bin in use");
    expect_reached(stall_cycles > 0, "inserts stalled");
    drain();
  endtask

  task automatic test_full_at_age();
    int bricks[$];
    longint c0;
    binner_bin bin;
    binner_bin other;
    tie_slots = 1;
    shuffle_bricks(bricks);
    sink_steady(0);

    // BinDepth - 1 samples, and the last one arrives in the age cycle
    c0 = cycle + 2;
    send_at(c0, bricks[0]);
    bin = model.brick_bin[bricks[0]];
    for (int k = 0; k < BinDepth - 2; k++) send(bricks[0]);
    send_at(c0 + AgeLimit, bricks[0]);
    expect_reached(bin.kind == CLOSE_AGED && bin.close_cycle == c0 + AgeLimit && bin.samples.size() == BinDepth - 1,
                   "bin one short of full closed by age");

    // the BinDepth-th sample in the bin's last cycle
    c0 = cycle + 2;
    send_at(c0, bricks[1]);
    bin = model.brick_bin[bricks[1]];
    for (int k = 0; k < BinDepth - 2; k++) send(bricks[1]);
    send_at(c0 + AgeLimit - 1, bricks[1]);
    send_at(c0 + AgeLimit, bricks[1]);
    expect_reached(bin.kind == CLOSE_FULL && bin.close_cycle == c0 + AgeLimit - 1, "bin filled in its last cycle");

    // one bin ages in the cycle another fills, twice, with the output stopped
    for (int round = 0; round < 2; round++) begin
      int aging = bricks[2 + 2 * round];
      int filling = bricks[3 + 2 * round];
      drain();
      sink_steady(0);
      c0 = cycle + 2;
      send_at(c0, aging);
      bin = model.brick_bin[aging];
      for (int k = 0; k < BinDepth; k++) send_at(c0 + AgeLimit - BinDepth + 1 + k, filling);
      other = bin_of(offer);
      expect_reached(bin.kind == CLOSE_AGED && other.kind == CLOSE_FULL && bin.close_cycle == c0 + AgeLimit
                     && other.close_cycle == c0 + AgeLimit, "age close and full close in one cycle");
      steps(LatencyMax + 2);
      sink_steady(100);
    end
    drain();
    expect_reached(model.age_and_full >= 2 && model.fills_at_last_cycle >= 1, "closes at the age boundary");
  endtask

  task automatic test_closing_brick();
    int bricks[$];
    longint c0;
    longint stalls_before;
    tie_slots = 1;
    shuffle_bricks(bricks);
    sink_steady(0);

    // the sample after the one that filled the bin
    for (int k = 0; k < BinDepth + 1; k++) send(bricks[0]);

    // the sample in the age cycle of a bin with several samples
    c0 = cycle + 2;
    send_at(c0, bricks[1]);
    send(bricks[1]);
    send(bricks[1]);
    send_at(c0 + AgeLimit, bricks[1]);
    drain();

    // the same with no bin free: the brick's bin ages while every other bin waits full
    sink_steady(0);
    for (int bin = 0; bin < NumBins - 1; bin++) begin
      for (int k = 0; k < BinDepth; k++) send(bricks[2 + bin % (NUM_BRICKS - 2)]);
    end
    c0 = cycle + 2;
    send_at(c0, bricks[1]);
    while (cycle < c0 + AgeLimit) step();
    stalls_before = stalls_on_aging;
    offer = make_sample(bricks[1], slot_for(bricks[1]));
    offer_valid = 1;
    steps(2 * LatencyMax + 20);
    expect_reached(stalls_on_aging > stalls_before, "stall for a brick whose bin ages with no bin free");
    drain();
  endtask

  task automatic test_reset();
    int bricks[$];
    tie_slots = 1;
    shuffle_bricks(bricks);

    // every bin full and one sample waiting
    sink_steady(0);
    for (int bin = 0; bin < NumBins; bin++) begin
      for (int k = 0; k < BinDepth; k++) send(bricks[bin % NUM_BRICKS]);
    end
    offer = make_sample(bricks[0], slot_for(bricks[0]));
    offer_valid = 1;
    steps(5);
    apply_reset(2 + $urandom_range(4));
    sink_steady(70);
    valid_percent = 80;
    brick_mode = BRICKS_ALL;
    generate_samples(2 * NumBins * BinDepth);
    drain();

    // reset in the middle of a bin on the output
    sink_steady(100);
    brick_mode = BRICKS_HOT;
    hot_bricks = bricks[0:1];
    valid_percent = 100;
    gen_left = 1 << 30;
    gen_on = 1;
    for (int k = 0; k < work_limit(); k++) begin
      if (out_valid && model.drain_queue.size() > 0 && model.drain_queue[0].sent > 0) break;
      step();
    end
    gen_on = 0;
    expect_reached(model.drain_queue.size() > 0 && model.drain_queue[0].sent > 0, "reset inside a bin");
    apply_reset(2);
    generate_samples(NumBins * BinDepth);
    drain();

    // reset with bins open, then the same bricks again
    sink_steady(0);
    for (int k = 0; k < 8; k++) send(bricks[k % 3]);
    steps(AgeLimit / 2);
    apply_reset(3);
    for (int k = 0; k < 8; k++) send(bricks[k % 3]);
    drain();
    expect_reached(resets_with_data >= 3, "reset with samples held");
  endtask

  task automatic test_all_open();
    int bricks[$];
    int most;
    longint stalls_before;
    int partial = (AgeLimit / (2 * NumBins) < BinDepth - 1) ? AgeLimit / (2 * NumBins) : BinDepth - 1;
    if (partial < 1) partial = 1;
    tie_slots = 1;
    shuffle_bricks(bricks);
    most = (NumBins < NUM_BRICKS) ? NumBins : NUM_BRICKS;

    // all but one bin open and partly full, the last closed full, output stopped
    sink_steady(0);
    for (int bin = 0; bin < most - 1; bin++) begin
      repeat ($urandom_range(partial, 1)) send(bricks[bin]);
    end
    for (int k = 0; k < BinDepth; k++) send(bricks[most - 1]);
    expect_reached(model.in_use() == NumBins, "every bin in use");
    stalls_before = stall_cycles;
    offer = make_sample(bricks[most - 1], slot_for(bricks[most - 1]));
    offer_valid = 1;
    steps(AgeLimit + 20);
    expect_reached(stall_cycles > stalls_before, "insert stalled with every bin in use");
    drain();

    // every bin open and partly full, output stopped so that none closes early, and a new brick
    if (NumBins < NUM_BRICKS) begin
      shuffle_bricks(bricks);
      sink_steady(0);
      for (int bin = 0; bin < NumBins; bin++) begin
        repeat ($urandom_range(partial, 1)) send(bricks[bin]);
      end
      stalls_before = stall_cycles;
      offer = make_sample(bricks[NumBins], slot_for(bricks[NumBins]));
      offer_valid = 1;
      steps(20);
      expect_reached(stall_cycles > stalls_before, "new brick stalled with every bin open");
      drain();
    end
  endtask

  // early closes with the output ready: a lone bin, a sample of its brick in the close cycle,
  // and a bin that follows a draining full bin without a gap
  task automatic test_early_close();
    int bricks[$];
    longint c0;
    binner_bin bin;
    binner_bin full;
    longint full_done;
    tie_slots = 1;
    shuffle_bricks(bricks);
    drain();

    // a lone bin closes as soon as the opening order shows it
    c0 = cycle + 2;
    send_at(c0, bricks[0]);
    bin = model.brick_bin[bricks[0]];
    while (cycle <= c0 + EarlyOpenMin + LatencyMax + 1) step();
    expect_reached(bin.kind == CLOSE_EARLY && bin.close_cycle == c0 + EarlyOpenMin, "lone bin closed early");
    if (bin.first_shown < 0 || bin.first_shown > bin.close_cycle + LatencyMax) begin
      fail($sformatf("bin closed early in cycle %0d first shown in cycle %0d", bin.close_cycle, bin.first_shown));
    end

    // a sample of the brick in the cycle its bin closes early opens a new bin
    c0 = cycle + 2;
    send_at(c0, bricks[1]);
    bin = model.brick_bin[bricks[1]];
    send_at(c0 + EarlyOpenMin, bricks[1]);
    expect_reached(bin.kind == CLOSE_EARLY && bin.samples.size() == 1 && model.opens_at_early > 0,
                   "sample in the early close cycle opened a new bin");
    drain();

    // a full bin waits on a stopped output while another brick's bin stays open, then the
    // open bin closes during the drain and follows the full one without a gap; a full bin
    // that fits the output buffer has been read whole while the output was stopped, and the
    // early close then waits for the ready, which can leave one empty cycle
    for (int round = 0; round < 3; round++) begin
      sink_steady(0);
      for (int k = 0; k < BinDepth; k++) send(bricks[2]);
      full = model.drain_queue[model.drain_queue.size() - 1];
      for (int k = 0; k <= round && k < BinDepth - 1; k++) send(bricks[3]);
      bin = model.brick_bin[bricks[3]];
      steps($urandom_range(8));
      expect_reached(bin.close_cycle < 0, "bin kept open while the output is stopped");
      sink_steady(100);
      while (full.sent < full.samples.size() && cycle < full.close_cycle + work_limit()) step();
      full_done = cycle - 1;
      while (bin.first_shown < 0 && cycle < full.close_cycle + work_limit()) step();
      if (bin.kind != CLOSE_EARLY || bin.first_shown > full_done + 1 + ((BinDepth <= OutBuffer) ? 1 : 0)) begin
        fail($sformatf("bin %0d closed %s in cycle %0d, first shown in cycle %0d, full bin %0d done in cycle %0d",
                       bin.number, kind_name(bin.kind), bin.close_cycle, bin.first_shown, full.number, full_done));
      end
      drain();
    end
    expect_reached(model.closes_early >= 5, "early closes");
  endtask

  task automatic test_random();
    longint stop = cycle + RandomCycles;
    int phases = 0;
    march_slots.delete();
    for (int k = 0; k < 64; k++) begin
      int slot = $urandom_range(NUM_SLOTS - 1);
      march_slots.push_back(slot);
      march_brick[slot] = $urandom_range(NUM_BRICKS - 1);
    end
    while (cycle < stop) begin
      int length = $urandom_range(4000, 300);
      int pick = $urandom_range(99);
      if (phases > 0 && $urandom_range(11) == 0) apply_reset(1 + $urandom_range(4));
      phases++;
      brick_mode = brick_mode_e'($urandom_range(4));
      one_brick = $urandom_range(NUM_BRICKS - 1);
      hot_bricks.delete();
      repeat ($urandom_range(8, 1)) hot_bricks.push_back($urandom_range(NUM_BRICKS - 1));
      tie_slots = $urandom_range(1);
      valid_percent = (pick < 40) ? 100 : ((pick < 80) ? $urandom_range(100, 50) : $urandom_range(40, 5));
      pick = $urandom_range(99);
      if (pick < 30) begin
        sink_steady(100);
      end else if (pick < 70) begin
        sink_steady($urandom_range(100, 30));
      end else if (pick < 85) begin
        sink_steady($urandom_range(20, 1));
      end else begin
        ready_percent = $urandom_range(100, 50);
        burst_off_min = 1;
        burst_off_max = $urandom_range(3 * AgeLimit, 2);
        burst_on_min = 1;
        burst_on_max = $urandom_range(8 * BinDepth, 2);
        burst_left = 0;
      end
      gen_left = 1 << 30;
      gen_on = 1;
      steps(length);
    end
    gen_on = 0;
    drain();
    $display("tb_binner: %0d random phases", phases);
    expect_reached(model.closes_aged > 0 && model.closes_full > 0 && model.closes_early > 0, "every kind of close");
  endtask

  task automatic run_test(string name);
    test_name = name;

    // the directed timing needs room for a few samples per bin and every bin opened within one age
    if (name != "random" && (BinDepth < 3 || AgeLimit < 2 * (NumBins + BinDepth))) begin
      $fatal(1, "tb_binner: %s needs BinDepth >= 3 and AgeLimit >= 2 * (NumBins + BinDepth)", name);
    end
    case (name)
      "one_brick": test_one_brick();
      "many_bricks": test_many_bricks();
      "every_bin_full": test_every_bin_full();
      "age_exact": test_age_exact();
      "backpressure": test_backpressure();
      "full_at_age": test_full_at_age();
      "closing_brick": test_closing_brick();
      "reset": test_reset();
      "all_open": test_all_open();
      "opening_order": test_opening_order();
      "early_close": test_early_close();
      "random": test_random();
      default: $fatal(1, "tb_binner: no test %s", name);
    endcase
  endtask

  initial begin
    string name;
    string all_tests[$];
    all_tests = '{"one_brick", "many_bricks", "every_bin_full", "age_exact", "backpressure", "full_at_age",
                  "closing_brick", "reset", "all_open", "opening_order", "early_close", "random"};
    if (!$value$plusargs("TEST=%s", name)) name = "all";
    model = new(NumBins, BinDepth, AgeLimit);
    test_name = "start";
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      next_t[slot] = FIX_W'($urandom_range(1000));
      slot_t_seen[slot] = 0;
    end
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_sample = junk();
    out_ready = 1'b0;
    apply_reset(4);

    if (name == "all") begin
      foreach (all_tests[i]) run_test(all_tests[i]);
    end else begin
      run_test(name);
    end
    drain();
    if (taken_count != sent_count + dropped_count || !model.empty()) begin
      fail($sformatf("%0d samples taken, %0d sent, %0d dropped by reset", taken_count, sent_count, dropped_count));
    end
    // each strobe counts its own kind of close, less those whose strobe a reset cut off
    if (perf_strobes[0] + perf_dropped[0] != model.closes_full)
      fail($sformatf("%0d perf_full_o strobes and %0d cut off by reset for %0d full bins", perf_strobes[0],
                     perf_dropped[0], model.closes_full));
    if (perf_strobes[1] + perf_dropped[1] != model.closes_aged)
      fail($sformatf("%0d perf_aged_o strobes and %0d cut off by reset for %0d bins closed by age",
                     perf_strobes[1], perf_dropped[1], model.closes_aged));
    if (perf_strobes[2] + perf_dropped[2] != model.closes_early)
      fail($sformatf("%0d perf_early_o strobes and %0d cut off by reset for %0d bins closed early",
                     perf_strobes[2], perf_dropped[2], model.closes_early));
    $display("tb_binner %s: bins %0d depth %0d age %0d, %0d cycles, %0d samples, %0d full, %0d aged and %0d early bins",
             name, NumBins, BinDepth, AgeLimit, cycle, sent_count, model.closes_full, model.closes_aged,
             model.closes_early);
    $display("tb_binner %s: %0d full, %0d aged and %0d early strobes, %0d, %0d and %0d cut off by reset", name,
             perf_strobes[0], perf_strobes[1], perf_strobes[2], perf_dropped[0], perf_dropped[1], perf_dropped[2]);
    $display("tb_binner %s: %0d stall cycles, first-sample latency up to %0d (%0d checked), bin switch up to %0d (%0d checked), perf delay %0d",
             name, stall_cycles, latency_worst, latency_checks, switch_worst, switch_checks, perf_delay);
    if (errors != 0) $error("tb_binner %s: FAIL, %0d errors", name, errors);
    else $display("tb_binner %s: PASS", name);
    $finish;
  end

endmodule
