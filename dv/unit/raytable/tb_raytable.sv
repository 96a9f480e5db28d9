module tb_raytable;

  import ftb_pkg::*;
  import raytable_ref_pkg::*;

  parameter int unsigned Slots = NUM_SLOTS;
  parameter int unsigned TrafficCycles = 30000;

  localparam int unsigned RateBundles = 400;
  localparam int unsigned ResetCycle = TrafficCycles / 3;
  localparam longint CycleLimit = 400_000;
  localparam int unsigned Keys = NUM_CTX * TILE_PIXELS;
  localparam int unsigned LaneSlots = Slots / NUM_LANES;
  localparam int unsigned HeldLane = 1;

  logic clk;
  logic rst_n;
  frame_cfg_t cfg;
  logic ctx_grant_valid;
  logic ctx_grant_ready;
  logic [CTX_W-1:0] ctx_grant;
  logic ctx_free_valid;
  logic [CTX_W-1:0] ctx_free;
  logic ray_valid;
  logic ray_ready;
  ray_t [NUM_LANES-1:0] ray;
  logic [NUM_LANES-1:0] req_valid;
  logic [NUM_LANES-1:0] req_ready;
  march_req_t [NUM_LANES-1:0] req;
  logic [NUM_LANES-1:0] end_valid;
  logic [NUM_LANES-1:0] end_ready;
  seg_end_t [NUM_LANES-1:0] seg_end;
  logic seg_count_valid;
  seg_count_t seg_count;
  logic seg_done_valid;
  logic [SLOT_W-1:0] seg_done_slot;
  logic acc_rd_valid;
  logic [SLOT_W-1:0] acc_rd_slot;
  acc_t acc_rd_data;
  logic acc_wr_valid;
  acc_wr_t acc_wr;
  logic [NUM_LANES-1:0] const_valid;
  logic [NUM_LANES-1:0] const_ready;
  pixel_t [NUM_LANES-1:0] const_px;
  logic fin_valid;
  logic fin_ready;
  pixel_t fin_px;
  logic slots_idle;
  logic [2:0] perf_rays;
  logic perf_segment;
  logic [SLOT_W:0] perf_slots_used;

  ftb_raytable #(
      .NumSlots(Slots)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cfg_i            (cfg),
      .ctx_grant_valid_o(ctx_grant_valid),
      .ctx_grant_ready_i(ctx_grant_ready),
      .ctx_grant_o      (ctx_grant),
      .ctx_free_valid_i (ctx_free_valid),
      .ctx_free_i       (ctx_free),
      .ray_valid_i      (ray_valid),
      .ray_ready_o      (ray_ready),
      .ray_i            (ray),
      .march_req_valid_o(req_valid),
      .march_req_ready_i(req_ready),
      .march_req_o      (req),
      .seg_end_valid_i  (end_valid),
      .seg_end_ready_o  (end_ready),
      .seg_end_i        (seg_end),
      .seg_count_valid_o(seg_count_valid),
      .seg_count_o      (seg_count),
      .seg_done_valid_i (seg_done_valid),
      .seg_done_slot_i  (seg_done_slot),
      .acc_rd_valid_i   (acc_rd_valid),
      .acc_rd_slot_i    (acc_rd_slot),
      .acc_rd_data_o    (acc_rd_data),
      .acc_wr_valid_i   (acc_wr_valid),
      .acc_wr_i         (acc_wr),
      .const_px_valid_o (const_valid),
      .const_px_ready_i (const_ready),
      .const_px_o       (const_px),
      .fin_px_valid_o   (fin_valid),
      .fin_px_ready_i   (fin_ready),
      .fin_px_o         (fin_px),
      .slots_idle_o     (slots_idle),
      .perf_rays_o      (perf_rays),
      .perf_segment_o   (perf_segment),
      .perf_slots_used_o(perf_slots_used)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // checks and statistics
  int errors = 0;
  longint cyc = 0;
  int rays_admitted = 0;
  int rays_inside = 0;
  int rays_outside = 0;
  int rays_finished = 0;
  int perf_sum = 0;
  int pixels_fin = 0;
  int pixels_const = 0;
  int pixels_hint = 0;
  int pixels_no_hint = 0;
  int forward_same = 0;
  int forward_next = 0;
  int fresh_reads = 0;
  int slot_reuses = 0;
  int early_done = 0;
  int term_before_end = 0;
  int term_after_end = 0;
  int term_last = 0;
  int term_reused = 0;
  int since_zero = 0;
  int band_high = 0;
  int slots_peak = 0;
  int term_percent;
  int outside_percent = 0;
  int fin_held_by_read = 0;
  int held_with_room = 0;
  int held_lane_admits = 0;
  bit hold_lane = 0;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) begin
      $error("cycle %0d: %s", cyc, what);
    end
  endtask

  // traffic knobs
  int hit_percent;
  int req_ready_percent;
  int end_percent;
  int px_ready_percent;
  int read_percent;
  int offer_percent;
  bit generate_rays;

  // rays by key {ctx, pix}
  bit key_live[Keys];
  bit key_hit[Keys];
  bit key_outside[Keys];
  logic [23:0] key_t_near[Keys];
  geom_t key_geom[Keys];
  logic [3:0][15:0] key_expect[Keys];
  logic [15:0] key_expect_depth[Keys];
  logic [HINT_W-1:0] key_expect_hint[Keys];
  bit key_finished[Keys];
  int bundle_count;
  bit bundle_valid;

  // slots
  bit slot_busy[Slots];
  int slot_key[Slots];
  bit slot_ended_seen[Slots];
  acc_t slot_acc[Slots];
  bit slot_fresh[Slots];
  bit slot_req_wait[Slots];
  logic [23:0] slot_next_t[Slots];
  bit slot_stop[Slots];
  int slot_count[Slots];
  int slot_segments[Slots];
  bit slot_end_pending[Slots];
  bit slot_counted[Slots];
  bit slot_held[Slots];
  int slot_ops_left[Slots];
  bit slot_in_job[Slots];
  longint slot_last_write[Slots];
  bit slot_ever_used[Slots];
  bit slot_term[Slots];
  bit slot_was_term[Slots];
  int slot_since[Slots];
  int slot_len[Slots];

  // proposal pass: the pass of the segment in flight, the proposal pass's since, what the last
  // proposal segment reported, and the segment expected next
  typedef enum int {
    NEXT_PROPOSAL,
    NEXT_MAIN_FIRST,
    NEXT_MAIN
  } next_kind_e;
  bit slot_pass[Slots];
  int slot_since_p[Slots];
  bit slot_prop_end[Slots];
  bit slot_main_done[Slots];
  next_kind_e slot_next_kind[Slots];
  prop_counts_t slot_codes[Slots];
  prop_counts_t slot_expect_codes[Slots];
  int slot_ops_total[Slots];
  bit slot_prev_term[Slots];
  int prop_requests = 0;
  int main_first_requests = 0;
  int main_requests = 0;
  int fin_trans_p_low = 0;
  int fin_prop_end = 0;
  int fin_after_main = 0;
  int skip_main = 0;
  int main_empty = 0;
  int main_reads_reused = 0;
  int since_p_zero = 0;
  int band_p_high = 0;

  // marcher stand-in
  typedef struct {
    longint   due;
    seg_end_t data;
  } end_item_t;
  end_item_t end_queue[NUM_LANES][$];
  bit end_cur_valid[NUM_LANES];
  seg_end_t end_cur[NUM_LANES];

  // tag manager and compositor stand-ins
  typedef struct {
    longint due;
    int slot;
  } done_item_t;
  done_item_t done_queue[$];
  int job_queue[$];
  typedef struct {
    longint due;
    int slot;
    acc_t expected;
    bit forwarded_same;
    bit forwarded_next;
    bit fresh;
  } read_item_t;
  read_item_t read_queue[$];
  typedef struct {
    int   slot;
    acc_t data;
  } write_item_t;
  write_item_t write_at[longint];

  // contexts
  bit ctx_held[NUM_CTX];
  longint ctx_release[NUM_CTX];

  function automatic acc_t fresh_acc();
    acc_t a;
    a = '0;
    a.trans = 24'h800000;
    a.trans_p = 24'h800000;
    return a;
  endfunction

  function automatic bit trans_p_low(acc_t a);
    return longint'(a.trans_p) < (longint'(cfg.wmin) << 7);
  endfunction

  function automatic logic [23:0] rand_fix(int unsigned limit);
    return 24'($urandom_range(limit));
  endfunction

  task automatic clear_models();
    for (int k = 0; k < Keys; k++) begin
      key_live[k] = 0;
      key_finished[k] = 0;
    end
    for (int s = 0; s < Slots; s++) begin
      slot_busy[s] = 0;
      slot_req_wait[s] = 0;
      slot_end_pending[s] = 0;
      slot_counted[s] = 0;
      slot_held[s] = 0;
      slot_in_job[s] = 0;
      slot_ops_left[s] = 0;
      slot_last_write[s] = -10;
      slot_ever_used[s] = 0;
      slot_term[s] = 0;
      slot_was_term[s] = 0;
    end
    for (int k = 0; k < NUM_LANES; k++) begin
      end_queue[k].delete();
      end_cur_valid[k] = 0;
    end
    done_queue.delete();
    job_queue.delete();
    read_queue.delete();
    write_at.delete();
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_held[c] = 0;
    end
    bundle_valid = 0;
  endtask

  task automatic drive_idle();
    ctx_grant_ready = 0;
    ctx_free_valid = 0;
    ctx_free = '0;
    ray_valid = 0;
    ray = '0;
    req_ready = '0;
    end_valid = '0;
    seg_end = '0;
    seg_done_valid = 0;
    seg_done_slot = '0;
    acc_rd_valid = 0;
    acc_rd_slot = '0;
    acc_wr_valid = 0;
    acc_wr = '0;
    const_ready = '0;
    fin_ready = 0;
  endtask

  // registered outputs of the previous edge
  task automatic observe();
    if (seg_count_valid) begin
      int s = int'(seg_count.slot);
      if (s >= Slots || !slot_busy[s] || !slot_end_pending[s] || slot_counted[s]) begin
        fail($sformatf("seg_count for slot %0d without a pending segment end", s));
      end else begin
        if (int'(seg_count.count) != slot_count[s]) begin
          fail($sformatf(
               "seg_count slot %0d count %0d expected %0d", s, seg_count.count, slot_count[s]));
        end
        slot_counted[s] = 1;
        if (slot_ops_left[s] == 0 && !slot_in_job[s]) begin
          done_queue.push_back('{due: cyc + $urandom_range(3), slot: s});
        end
      end
    end
    if (perf_segment !== seg_count_valid) fail("segment strobe does not follow seg_count");
    if (32'(perf_slots_used) > Slots) fail($sformatf("slots in use %0d", perf_slots_used));
    if (int'(perf_slots_used) > slots_peak) slots_peak = int'(perf_slots_used);
    while (read_queue.size() > 0 && read_queue[0].due == cyc) begin
      read_item_t item = read_queue.pop_front();
      if (acc_rd_data !== item.expected) begin
        fail($sformatf("acc read slot %0d got %h expected %h", item.slot, acc_rd_data, item.expected
             ));
      end
      if (item.forwarded_same) forward_same++;
      if (item.forwarded_next) forward_next++;
      if (item.fresh) fresh_reads++;
    end
  endtask

  // compositor writes and reads
  task automatic drive_compositor();
    acc_wr_valid = 0;
    acc_wr.terminate = 0;
    acc_wr.hot_high = '0;
    acc_wr.hot_low = '0;
    acc_rd_valid = 0;
    if (write_at.exists(cyc)) begin
      write_item_t w = write_at[cyc];
      bit terminate;
      write_at.delete(cyc);
      // termination only in a main segment
      terminate = ($urandom % 100) < term_percent && !slot_pass[w.slot];
      acc_wr_valid = 1;
      acc_wr.slot = SLOT_W'(w.slot);
      // slot groups of lane slot mod 4 and index slot / 4
      acc_wr.hot_high[w.slot%NUM_LANES][(w.slot/NUM_LANES)/WR_LOW_N] = 1'b1;
      acc_wr.hot_low[w.slot%NUM_LANES][(w.slot/NUM_LANES)%WR_LOW_N] = 1'b1;
      acc_wr.terminate = terminate;
      acc_wr.acc = w.data;
      slot_acc[w.slot] = w.data;
      slot_fresh[w.slot] = 0;
      slot_held[w.slot] = 0;
      slot_last_write[w.slot] = cyc;
      if (terminate) begin
        // the pixel is final now, the rest of the segment is squashed
        int key = slot_key[w.slot];
        if (slot_counted[w.slot] || slot_end_pending[w.slot]) begin
          term_after_end++;
          if (slot_ops_left[w.slot] == 0 && !slot_stop[w.slot]) term_last++;
        end else begin
          term_before_end++;
        end
        key_expect[key] = ref_rgba(w.data, cfg.bg);
        key_expect_depth[key] = ref_depth(w.data, cfg.depth_scale);
        key_expect_hint[key] = ref_hint(w.data);
        key_finished[key] = 1;
        slot_term[w.slot] = 1;
        slot_ops_left[w.slot] = 0;
      end
      if (slot_ops_left[w.slot] == 0) begin
        slot_in_job[w.slot] = 0;
        if (slot_counted[w.slot]) begin
          done_queue.push_back('{due: cyc + $urandom_range(4), slot: w.slot});
        end
      end else begin
        job_queue.push_back(w.slot);
      end
    end
    if (($urandom % 100) < read_percent) begin
      // re-pick-ups right after a write go first in most cycles
      int first_pick = -1;
      if (($urandom % 4) != 0) begin
        for (int j = 0; j < job_queue.size(); j++) begin
          int s = job_queue[j];
          if (!slot_held[s] && slot_last_write[s] >= cyc - 1) begin
            first_pick = j;
            break;
          end
        end
      end
      for (int j = (first_pick < 0) ? 0 : first_pick; j < job_queue.size(); j++) begin
        int s = job_queue[j];
        if (!slot_held[s] && (first_pick >= 0 || ($urandom % 4) != 0)) begin
          longint w;
          acc_t   next;
          acc_t   expected;
          job_queue.delete(j);
          acc_rd_valid = 1;
          acc_rd_slot  = SLOT_W'(s);
          expected = slot_acc[s];
          expected.proposal = slot_pass[s];
          if (!slot_pass[s] && slot_prev_term[s] && cfg.proposal) main_reads_reused++;
          read_queue.push_back('{due: cyc + ACC_READ_LATENCY, slot: s, expected: expected,
                               forwarded_same: slot_last_write[s] == cyc,
                               forwarded_next: slot_last_write[s] == cyc - 1, fresh: slot_fresh[s]
                               });
          slot_held[s] = 1;
          slot_ops_left[s]--;
          w = cyc + ACC_READ_LATENCY + $urandom_range(2);
          while (write_at.exists(w)) w++;
          if (slot_pass[s]) begin
            // a proposal hand-back: T_P and the codes composited so far, the rest as read
            int done_ops;
            next = slot_acc[s];
            next.trans_p = 24'((longint'(slot_acc[s].trans_p) * $urandom_range(256)) >> 8);
            done_ops = slot_ops_total[s] - slot_ops_left[s];
            next.counts = slot_codes[s];
            for (int i = done_ops; i < SEG_MAX; i++) next.counts[i] = '0;
          end else begin
            next = slot_acc[s];
            next.trans = 24'((longint'(slot_acc[s].trans) * $urandom_range(256)) >> 8);
            for (int ch = 0; ch < 3; ch++) begin
              next.color[ch] = ($urandom % 8 == 0) ? rand_fix(24'hFFFFFF) : rand_fix(24'h800000);
            end
            next.depth  = rand_fix(24'hFFFFFF);
            next.front_found = ($urandom % 4) != 0;
            next.front = HINT_W'($urandom);
          end
          next.proposal = slot_pass[s];
          write_at[w] = '{slot: s, data: next};
          break;
        end
      end
    end
  endtask

  // the next segment after an accounted segment with proposals, from the Segments rules; returns
  // whether the ray is finalized instead
  function automatic bit proposal_done(int s);
    bit codes_any;
    bit prop_left;
    prop_left = !slot_prop_end[s] && !trans_p_low(slot_acc[s]);
    if (slot_pass[s]) begin
      // a proposal segment of no samples has no hand-back and so no codes
      codes_any = slot_ops_total[s] != 0 && slot_acc[s].counts != '0;
      if (codes_any) begin
        slot_next_kind[s] = NEXT_MAIN_FIRST;
        slot_expect_codes[s] = slot_acc[s].counts;
        return 1'b0;
      end
      skip_main++;
    end else if (!slot_main_done[s]) begin
      slot_next_kind[s] = NEXT_MAIN;
      return 1'b0;
    end
    if (prop_left) begin
      slot_next_kind[s] = NEXT_PROPOSAL;
      return 1'b0;
    end
    if (slot_prop_end[s]) fin_prop_end++;
    else fin_trans_p_low++;
    if (!slot_pass[s]) fin_after_main++;
    return 1'b1;
  endfunction

  // tag manager accounting
  task automatic drive_seg_done();
    seg_done_valid = 0;
    for (int j = 0; j < done_queue.size(); j++) begin
      if (done_queue[j].due <= cyc) begin
        int s = done_queue[j].slot;
        int key = slot_key[s];
        done_queue.delete(j);
        seg_done_valid = 1;
        seg_done_slot = SLOT_W'(s);
        slot_end_pending[s] = 0;
        slot_counted[s] = 0;
        if (slot_term[s]) begin
          // no further segment; the slot may return once its finalize read is done
          slot_busy[s] = 0;
          slot_was_term[s] = 1;
        end else if (cfg.proposal ? proposal_done(s) : slot_stop[s]) begin
          key_expect[key] = ref_rgba(slot_acc[s], cfg.bg);
          key_expect_depth[key] = ref_depth(slot_acc[s], cfg.depth_scale);
          key_expect_hint[key] = ref_hint(slot_acc[s]);
          key_finished[key] = 1;
          slot_busy[s] = 0;
        end else begin
          slot_req_wait[s] = 1;
        end
        break;
      end
    end
  endtask

  // marcher requests
  // a continuation with proposals against the segment the rules call for
  task automatic check_pass_request(int s, march_req_t r);
    int band;
    int since;
    case (slot_next_kind[s])
      NEXT_PROPOSAL: begin
        prop_requests++;
        if (r.proposal !== 1'b1 || r.main_first !== 1'b0 || r.counts !== '0) begin
          fail($sformatf("slot %0d expected a proposal segment, got proposal %b main_first %b", s,
                         r.proposal, r.main_first));
        end
        if (r.t_start !== slot_next_t[s]) fail("proposal continuation t_start is not the next t");
        band  = trans_band(slot_acc[s].trans_p);
        since = slot_since_p[s];
        if (since == 0) since_p_zero++;
        if (band == 3) band_p_high++;
      end
      NEXT_MAIN_FIRST, NEXT_MAIN: begin
        bit first_main = slot_next_kind[s] == NEXT_MAIN_FIRST;
        if (first_main) main_first_requests++;
        else main_requests++;
        if (r.proposal !== 1'b0 || r.main_first !== first_main
            || r.counts !== (first_main ? slot_expect_codes[s] : '0)) begin
          fail($sformatf("slot %0d expected main segment (first %b codes %h), got proposal %b main_first %b codes %h",
                         s, first_main, slot_expect_codes[s], r.proposal, r.main_first, r.counts));
        end
        if (r.t_start !== '0) fail("main continuation t_start is not zero");
        band  = trans_band(slot_acc[s].trans);
        since = slot_since[s];
        if (since == 0) since_zero++;
        if (band == 3) band_high++;
      end
      default: fail("no continuation expected");
    endcase
    if (int'(r.len) != seg_length(cfg.seg_table[4*band+since])) begin
      fail($sformatf("continuation len %0d slot %0d proposal %b band %0d since %0d", r.len, s,
                     r.proposal, band, since));
    end
  endtask

  task automatic take_request(int lane, march_req_t r);
    int s = int'(r.slot);
    int count;
    seg_end_t e;
    if (s >= Slots || (s % NUM_LANES) != lane) begin
      fail($sformatf("request on lane %0d for slot %0d", lane, s));
      return;
    end
    if (r.first) begin
      int key = int'(r.geom.t_far) % Keys;
      if (slot_busy[s]) begin
        fail($sformatf("slot %0d handed out again before its ray finished", s));
      end
      if (!key_live[key] || !key_hit[key] || r.geom !== key_geom[key]) begin
        fail($sformatf("first request for slot %0d carries unknown geometry", s));
        return;
      end
      if (r.t_start !== key_t_near[key]) fail("first request t_start is not t_near");
      if (int'(r.len) != seg_length(cfg.seg_table[SEG_SINCE_MAX])) begin
        fail($sformatf("first request len %0d", r.len));
      end
      if (r.proposal !== cfg.proposal || r.main_first !== 1'b0 || r.counts !== '0) begin
        fail($sformatf("first request slot %0d proposal %b main_first %b", s, r.proposal,
                       r.main_first));
      end
      slot_pass[s] = cfg.proposal;
      slot_since_p[s] = SEG_SINCE_MAX;
      slot_prop_end[s] = 0;
      slot_main_done[s] = 0;
      slot_prev_term[s] = slot_was_term[s];
      if (slot_ever_used[s]) slot_reuses++;
      if (slot_was_term[s]) term_reused++;
      slot_was_term[s] = 0;
      slot_term[s] = 0;
      slot_since[s] = SEG_SINCE_MAX;
      slot_ever_used[s] = 1;
      slot_busy[s] = 1;
      slot_key[s] = key;
      slot_acc[s] = fresh_acc();
      slot_fresh[s] = 1;
      slot_segments[s] = 0;
      slot_last_write[s] = -10;
    end else begin
      if (!slot_busy[s] || !slot_req_wait[s]) begin
        fail($sformatf("continuation for slot %0d that is not waiting", s));
        return;
      end
      if (cfg.proposal) begin
        check_pass_request(s, r);
      end else begin
        if (r.proposal !== 1'b0 || r.main_first !== 1'b0 || r.counts !== '0) begin
          fail($sformatf("continuation slot %0d without proposals carries proposal fields", s));
        end
        if (r.t_start !== slot_next_t[s]) fail("continuation t_start is not the next t");
        if (int'(r.len) != seg_length(cfg.seg_table[4*trans_band(slot_acc[s].trans)+slot_since[s]]))
            begin
          fail($sformatf("continuation len %0d slot %0d band %0d since %0d", r.len, s,
                         trans_band(slot_acc[s].trans), slot_since[s]));
        end
        if (slot_since[s] == 0) since_zero++;
        if (trans_band(slot_acc[s].trans) == 3) band_high++;
      end
      slot_pass[s] = r.proposal;
      slot_req_wait[s] = 0;
    end
    slot_segments[s]++;
    count = ($urandom % 8 == 0) ? 0 : $urandom_range(int'(r.len));
    e = '0;
    e.slot = r.slot;
    e.proposal = r.proposal;
    e.count = CNT_W'(count);
    e.next_t = rand_fix(24'hFFFFFF);
    e.contact = ($urandom % 3) == 0;
    if (cfg.proposal && !r.proposal) begin
      // a main segment never ends the ray, and reports when its proposal segment's samples are done
      e.done = ($urandom % 2 == 0) || slot_segments[s] >= 12;
      if (count == 0) main_empty++;
    end else begin
      e.ended = ($urandom % 3 == 0) || slot_segments[s] >= 6;
    end
    if (r.proposal) begin
      // codes of the segment's samples, at times all zero
      slot_codes[s] = '0;
      if ($urandom % 3 != 0) begin
        for (int i = 0; i < count; i++) slot_codes[s][i] = prop_count_t'($urandom_range(PROP_P_MAX + 1));
      end
    end
    slot_ops_total[s] = count;
    // the compositor may take the samples before the count is known
    slot_counted[s] = 0;
    slot_ops_left[s] = count;
    if (count != 0) begin
      slot_in_job[s] = 1;
      job_queue.push_back(s);
    end
    // some segment ends come late, as from a thread skipping a long empty stretch, so that the
    // compositor can finish or terminate the segment before its count is known
    if ($urandom % 4 == 0) begin
      end_queue[lane].push_back('{due: cyc + 40 + $urandom_range(200), data: e});
    end else begin
      end_queue[lane].push_back('{due: cyc + 1 + $urandom_range(end_percent), data: e});
    end
  endtask

  task automatic drive_marcher();
    for (int k = 0; k < NUM_LANES; k++) begin
      req_ready[k] = (($urandom % 100) < req_ready_percent) && !(hold_lane && k == HeldLane);
      if (req_valid[k] && req_ready[k]) begin
        take_request(k, req[k]);
      end
      if (!end_cur_valid[k]) begin
        for (int j = 0; j < end_queue[k].size(); j++) begin
          if (end_queue[k][j].due <= cyc) begin
            end_cur[k] = end_queue[k][j].data;
            end_cur_valid[k] = 1;
            end_queue[k].delete(j);
            break;
          end
        end
      end
      end_valid[k] = end_cur_valid[k];
      seg_end[k]   = end_cur_valid[k] ? end_cur[k] : '0;
    end
  endtask

  // seg_end handshakes, after ready has settled
  task automatic settle_marcher();
    for (int k = 0; k < NUM_LANES; k++) begin
      if (end_valid[k] && end_ready[k]) begin
        int s = int'(end_cur[k].slot);
        slot_end_pending[s] = 1;
        slot_count[s] = int'(end_cur[k].count);
        slot_stop[s] = end_cur[k].ended || end_cur[k].count == 0;
        if (cfg.proposal && end_cur[k].proposal) begin
          slot_next_t[s] = end_cur[k].next_t;
          slot_prop_end[s] = slot_stop[s];
          slot_since_p[s] = end_cur[k].contact ? 0 :
              ((slot_since_p[s] == SEG_SINCE_MAX) ? SEG_SINCE_MAX : slot_since_p[s] + 1);
        end else begin
          if (!cfg.proposal) slot_next_t[s] = end_cur[k].next_t;
          slot_main_done[s] = end_cur[k].done;
          slot_since[s] = end_cur[k].contact ? 0 :
              ((slot_since[s] == SEG_SINCE_MAX) ? SEG_SINCE_MAX : slot_since[s] + 1);
        end
        end_cur_valid[k] = 0;
      end
    end
  endtask

  // writeback sink
  task automatic drive_sink();
    logic [3:0][15:0] bg_rgba;
    for (int ch = 0; ch < 3; ch++) bg_rgba[ch] = fp16_of_fixed(min_u(cfg.bg[ch], 'h8000) << 8, 23);
    bg_rgba[3] = 16'h0000;
    for (int k = 0; k < NUM_LANES; k++) begin
      const_ready[k] = ($urandom % 100) < px_ready_percent;
      if (const_valid[k] && const_ready[k]) begin
        int key = {const_px[k].ctx, const_px[k].pix};
        pixels_const++;
        if (!key_live[key] || key_hit[key]) begin
          fail($sformatf("constant pixel %0d not of a live missing ray", key));
        end else if (const_px[k].outside !== key_outside[key]) begin
          fail($sformatf("constant pixel %0d outside flag %b", key, const_px[k].outside));
        end else if (int'(const_px[k].pix) % NUM_LANES != k) begin
          fail("constant pixel on the wrong lane");
        end else if (const_px[k].rgba !== bg_rgba || const_px[k].depth !== 16'd0) begin
          fail($sformatf("constant pixel %h expected %h", const_px[k].rgba, bg_rgba));
        end else if (const_px[k].hint !== '0) begin
          fail($sformatf("constant pixel %0d hint %h", key, const_px[k].hint));
        end
        key_live[key] = 0;
        rays_finished++;
      end
    end
    fin_ready = ($urandom % 100) < px_ready_percent;
    if (fin_valid && fin_ready) begin
      int key = {fin_px.ctx, fin_px.pix};
      pixels_fin++;
      if (!key_live[key] || !key_hit[key] || !key_finished[key]) begin
        fail($sformatf("finalized pixel %0d not of an ended ray", key));
      end else if (fin_px.outside !== 1'b0) begin
        fail($sformatf("finalized pixel %0d marked outside", key));
      end else if (fin_px.rgba !== key_expect[key] || fin_px.depth !== key_expect_depth[key]) begin
        fail($sformatf(
             "pixel %0d got %h/%h expected %h/%h",
             key,
             fin_px.rgba,
             fin_px.depth,
             key_expect[key],
             key_expect_depth[key]
             ));
      end else if (fin_px.hint !== key_expect_hint[key]) begin
        fail($sformatf("pixel %0d hint %h expected %h", key, fin_px.hint, key_expect_hint[key]));
      end else if (fin_px.hint != '0) begin
        pixels_hint++;
      end else begin
        pixels_no_hint++;
      end
      key_live[key] = 0;
      rays_finished++;
    end
  endtask

  // contexts
  task automatic drive_contexts();
    ctx_free_valid = 0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (ctx_held[c] && ctx_release[c] <= cyc) begin
        ctx_held[c] = 0;
        ctx_free_valid = 1;
        ctx_free = CTX_W'(c);
        break;
      end
    end
    ctx_grant_ready = ($urandom % 4) == 0;
    if (ctx_grant_valid && ctx_grant_ready) begin
      if (ctx_held[ctx_grant]) fail("context granted twice");
      ctx_held[ctx_grant] = 1;
      ctx_release[ctx_grant] = cyc + 1 + $urandom_range(40);
    end
  endtask

  // ray source
  task automatic drive_rays();
    if (!bundle_valid && generate_rays) begin
      bit clash = 0;
      for (int k = 0; k < NUM_LANES; k++) begin
        int key = (bundle_count * NUM_LANES + k) % Keys;
        clash |= key_live[key];
      end
      if (!clash && ($urandom % 100) < offer_percent) begin
        for (int k = 0; k < NUM_LANES; k++) begin
          int key = (bundle_count * NUM_LANES + k) % Keys;
          ray[k].ctx = CTX_W'(key >> PIX_W);
          ray[k].pix = PIX_W'(key);
          ray[k].hit = ($urandom % 100) < hit_percent;
          ray[k].outside = ($urandom % 100) < outside_percent;
          ray[k].t_near = rand_fix(24'hFFFFFF);
          ray[k].geom = {
            $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
          };
          ray[k].geom.t_far = 24'(key);
        end
        bundle_valid = 1;
        bundle_count++;
      end
    end
    ray_valid = bundle_valid;
  endtask

  task automatic settle_rays();
    bit all_hit = 1;
    bit room = 1;
    perf_sum += int'(perf_rays);
    // a bundle of hit rays is taken whenever every lane has a free slot, however full the
    // request queues are
    for (int k = 0; k < NUM_LANES; k++) begin
      all_hit &= ray[k].hit && !ray[k].outside;
      room &= 32'(dut.lane_allocated[k]) < LaneSlots;
    end
    if (ray_valid && all_hit && room && !ray_ready) begin
      held_with_room++;
      fail("hit rays held while every lane has a free slot");
    end
    if (ray_valid && ray_ready && hold_lane && ray[HeldLane].hit && !ray[HeldLane].outside) begin
      held_lane_admits++;
    end
    if (ray_valid && ray_ready) begin
      for (int k = 0; k < NUM_LANES; k++) begin
        int key = {ray[k].ctx, ray[k].pix};
        key_live[key] = 1;
        // an outside ray is taken as a miss whatever its hit flag
        key_hit[key] = ray[k].hit && !ray[k].outside;
        key_outside[key] = ray[k].outside;
        rays_inside += !ray[k].outside;
        rays_outside += ray[k].outside;
        key_finished[key] = 0;
        key_t_near[key] = ray[k].t_near;
        key_geom[key] = ray[k].geom;
      end
      rays_admitted += NUM_LANES;
      bundle_valid = 0;
    end
  endtask

  // one clock of every stand-in
  task automatic step();
    @(negedge clk);
    cyc++;
    if (cyc > CycleLimit) begin
      $error("watchdog: cycle limit %0d reached", CycleLimit);
      $finish;
    end
    observe();
    drive_compositor();
    drive_seg_done();
    drive_marcher();
    drive_sink();
    drive_contexts();
    drive_rays();
    #1;
    settle_marcher();
    settle_rays();
    // a finalize read that waits for a compositor read of its bank
    if (dut.fin_port_busy && (dut.fin_valid || dut.term_valid) && dut.fin_credit
        && !dut.fin_free_busy) begin
      fin_held_by_read++;
    end
  endtask

  int live_rays;
  function automatic int count_live();
    int n = 0;
    for (int k = 0; k < Keys; k++) n += key_live[k];
    return n;
  endfunction

  task automatic drain(string phase);
    longint start = cyc;
    generate_rays = 0;
    while (count_live() != 0 || !slots_idle) begin
      step();
      if (cyc - start > 50_000) begin
        fail($sformatf("%s: drain did not finish, %0d rays left", phase, count_live()));
        return;
      end
    end
  endtask

  task automatic do_reset();
    rst_n = 0;
    drive_idle();
    clear_models();
    perf_sum = 0;
    rays_admitted = 0;
    rays_inside = 0;
    repeat (3) @(negedge clk);
    rst_n = 1;
  endtask

  initial begin
    int seed;
    int rate_hs;
    bit rate_gap;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    cfg = '0;
    cfg.seg_table = {$urandom};
    cfg.bg[0] = 16'($urandom);
    cfg.bg[1] = ($urandom % 2) ? 16'h8000 : 16'($urandom % 'h8000);
    cfg.bg[2] = 16'($urandom);
    cfg.depth_scale = 16'($urandom);
    bundle_count = 0;
    rst_n = 0;
    drive_idle();
    clear_models();
    repeat (3) @(negedge clk);
    rst_n = 1;

    // miss-only stream at four rays a cycle
    hit_percent = 0;
    outside_percent = 25;
    term_percent = 0;
    req_ready_percent = 100;
    end_percent = 4;
    px_ready_percent = 100;
    read_percent = 100;
    offer_percent = 100;
    generate_rays = 1;
    rate_hs = 0;
    rate_gap = 0;
    repeat (2) step();
    for (int i = 0; i < RateBundles; i++) begin
      step();
      if (!ray_ready) rate_gap = 1;
      rate_hs += (ray_valid && ray_ready);
    end
    if (rate_gap || rate_hs != RateBundles) begin
      fail($sformatf("miss-only rate %0d bundles in %0d cycles", rate_hs, RateBundles));
    end
    drain("rate");

    // random traffic, with a reset in the middle
    term_percent  = 15;
    hit_percent   = 75;
    offer_percent = 90;
    generate_rays = 1;
    for (int i = 0; i < TrafficCycles; i++) begin
      if (i % 2000 == 0) begin
        req_ready_percent = 30 + $urandom_range(70);
        end_percent = $urandom_range(30);
        px_ready_percent = 20 + $urandom_range(80);
        read_percent = 30 + $urandom_range(70);
        hit_percent = 50 + $urandom_range(50);
        outside_percent = ($urandom % 2 == 0) ? 0 : 1 + $urandom_range(20);
        term_percent = ($urandom % 3 == 0) ? 0 : $urandom_range(40);
      end
      if (i == ResetCycle) begin
        do_reset();
      end
      step();
    end
    drain("traffic");

    // one lane's marcher takes nothing: rays keep coming until that lane has no free slot,
    // far past its request queue, and the lane's rays all complete once it takes again
    hit_percent = 100;
    outside_percent = 0;
    term_percent = 10;
    offer_percent = 100;
    req_ready_percent = 100;
    end_percent = 4;
    px_ready_percent = 100;
    read_percent = 100;
    hold_lane = 1;
    held_lane_admits = 0;
    generate_rays = 1;
    begin
      automatic longint start = cyc;
      while (32'(dut.lane_allocated[HeldLane]) < LaneSlots && cyc - start < 20_000) step();
      repeat (20) step();
      if (held_lane_admits != LaneSlots) begin
        fail($sformatf("held lane took %0d rays, expected all of its %0d slots", held_lane_admits,
                       LaneSlots));
      end
      if (ray_ready || !ray_valid) fail("rays still taken with the held lane out of slots");
      if (req_valid[HeldLane] !== 1'b1) fail("held lane shows no request");
    end
    hold_lane = 0;
    drain("held lane");

    // random traffic with proposals, T_P falling below W in some rays
    cfg.proposal = 1'b1;
    cfg.prop_p = PROP_P_W'($urandom);
    cfg.wmin = 16'h1000 + 16'($urandom % 'h3000);
    term_percent = 10;
    hit_percent = 90;
    outside_percent = 5;
    offer_percent = 90;
    generate_rays = 1;
    for (int i = 0; i < TrafficCycles; i++) begin
      if (i % 2000 == 0) begin
        req_ready_percent = 30 + $urandom_range(70);
        end_percent = $urandom_range(30);
        px_ready_percent = 20 + $urandom_range(80);
        read_percent = 30 + $urandom_range(70);
        term_percent = ($urandom % 3 == 0) ? 0 : $urandom_range(30);
      end
      step();
    end
    drain("proposal traffic");
    cfg.proposal = 1'b0;
    $display("tb_raytable: proposal requests %0d, first main %0d, later main %0d, main skipped %0d, empty main %0d",
             prop_requests, main_first_requests, main_requests, skip_main, main_empty);
    $display("tb_raytable: finalized after the ray ended %0d, with T_P below W %0d, after a main segment %0d",
             fin_prop_end, fin_trans_p_low, fin_after_main);
    $display("tb_raytable: main reads in slots of terminated rays %0d, proposal since zero %0d, band 3 %0d",
             main_reads_reused, since_p_zero, band_p_high);
    if (prop_requests == 0 || main_first_requests == 0 || main_requests == 0 || skip_main == 0
        || main_empty == 0 || fin_prop_end == 0 || fin_trans_p_low == 0 || fin_after_main == 0
        || main_reads_reused == 0 || since_p_zero == 0 || band_p_high == 0) begin
      fail("proposal traffic did not reach every case");
    end

    if (perf_sum != rays_inside) fail($sformatf("perf rays %0d of %0d inside", perf_sum, rays_inside));
    if (rays_outside == 0) fail("no outside ray admitted");
    if (rays_finished == 0 || pixels_fin == 0 || forward_same == 0 || forward_next == 0
        || fresh_reads == 0 || slot_reuses == 0) begin
      fail("traffic did not reach every case");
    end
    if (term_before_end == 0 || term_after_end == 0 || term_last == 0 || term_reused == 0
        || since_zero == 0 || band_high == 0 || fin_held_by_read == 0) begin
      fail($sformatf("termination, policy or port case not reached: %0d %0d %0d %0d %0d %0d %0d",
                     term_before_end, term_after_end, term_last, term_reused, since_zero,
                     band_high, fin_held_by_read));
    end
    if (pixels_hint == 0 || pixels_no_hint == 0) begin
      fail($sformatf("finalized pixels with a hint %0d, without %0d", pixels_hint, pixels_no_hint));
    end
    if (perf_slots_used != 0) fail($sformatf("%0d slots in use after the drain", perf_slots_used));
    $display("tb_raytable: slots %0d, rays %0d, outside %0d, finished %0d, fin %0d, const %0d", Slots,
             rays_admitted, rays_outside, rays_finished, pixels_fin, pixels_const);
    $display("tb_raytable: forwarded same %0d next %0d, fresh reads %0d, slot reuses %0d",
             forward_same, forward_next, fresh_reads, slot_reuses);
    $display("tb_raytable: terminations before the end %0d, after it %0d, on the last sample %0d",
             term_before_end, term_after_end, term_last);
    $display("tb_raytable: slots in use at most %0d", slots_peak);
    $display("tb_raytable: finalized pixels with a hint %0d, with hint zero %0d", pixels_hint,
             pixels_no_hint);
    $display("tb_raytable: finalize reads held by a compositor read %0d cycles, held lane took %0d rays",
             fin_held_by_read, held_lane_admits);
    if (errors != 0) begin
      $error("tb_raytable: %0d errors", errors);
    end else begin
      $display("tb_raytable: PASS");
    end
    $finish;
  end

endmodule
