// walker internals, one lane and walker each
`define TB_WALK(lane, walker) dut.g_lane[lane].u_lane.g_walker[walker].u_walk
`define TB_THREAD_ISSUES(lane, walker) \
  thread_issues[lane][walker*WalkThreads+th] += `TB_WALK(lane, walker).issue \
      && `TB_WALK(lane, walker).step_thread[th];
`define TB_SKIP(lane, walker) int'(`TB_WALK(lane, walker).dec_skip)
`define TB_BLOCK_SKIP(lane, walker) \
  int'(`TB_WALK(lane, walker).dec_skip && `TB_WALK(lane, walker).dec_block_empty_q)
`define TB_LANE_BOTH(lane, name) int'(dut.g_lane[lane].u_lane.name == '1)
`define TB_LANE_SPLIT(lane) \
  int'(dut.g_lane[lane].u_lane.accept && (dut.g_lane[lane].u_lane.walk_has_free != '1))
`define TB_COARSE_MATCH(lane, walker, beat) \
  (`TB_WALK(lane, walker).u_occ.u_coarse_ram.g_array.mem[beat] === grid.coarse_beat(beat))

module tb_marcher;

  import ftb_pkg::*;
  import marcher_ref_pkg::*;

  localparam int unsigned WatchdogCycles = 5000;
  localparam longint CycleLimit = 3_000_000;
  localparam int unsigned RateWarmup = 400;
  localparam int unsigned RateWindow = 4000;
  localparam int unsigned RandomPhases = 40;
  localparam int unsigned LaneWalkers = 2;
  localparam int unsigned WalkThreads = 16;
  localparam int unsigned LaneThreads = LaneWalkers * WalkThreads;
  // a lane alone on full segments of eight loses one issue a segment to the look-ahead that
  // finds the next occupied point, and a few to points dropped at the close
  localparam int unsigned LaneRateFloor = 85;

  logic clk;
  logic rst_n;
  frame_cfg_t cfg;
  logic occ_wr_valid;
  occ_wr_t occ_wr;
  logic [NUM_LANES-1:0] req_valid;
  logic [NUM_LANES-1:0] req_ready;
  march_req_t [NUM_LANES-1:0] req;
  logic [NUM_LANES-1:0] end_valid;
  logic [NUM_LANES-1:0] end_ready;
  seg_end_t [NUM_LANES-1:0] seg_end;
  logic sample_valid;
  logic sample_ready;
  sample_t sample;
  logic idle;
  logic perf_emitted;
  lane_perf_t [NUM_LANES-1:0] perf_lane;
  logic [NUM_SLOTS-1:0] slot_dead;
  logic [NUM_SLOTS-1:0] dead_model;

  ftb_marcher dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cfg_i            (cfg),
      .slot_dead_i      (slot_dead),
      .occ_wr_valid_i   (occ_wr_valid),
      .occ_wr_i         (occ_wr),
      .march_req_valid_i(req_valid),
      .march_req_ready_o(req_ready),
      .march_req_i      (req),
      .seg_end_valid_o  (end_valid),
      .seg_end_ready_i  (end_ready),
      .seg_end_o        (seg_end),
      .sample_valid_o   (sample_valid),
      .sample_ready_i   (sample_ready),
      .sample_o         (sample),
      .idle_o           (idle),
      .perf_emitted_o   (perf_emitted),
      .perf_lane_o      (perf_lane)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // expected traffic per slot
  sample_t exp_samples[NUM_SLOTS][$];
  seg_end_t exp_end[NUM_SLOTS];
  bit exp_end_valid[NUM_SLOTS];

  // ray table model
  bit ray_active[NUM_SLOTS];
  bit ray_waiting[NUM_SLOTS];
  geom_t ray_geom[NUM_SLOTS];
  logic [FIX_W-1:0] ray_next_t[NUM_SLOTS];
  bit ray_prev_occ[NUM_SLOTS];
  march_req_t held_req[NUM_LANES];

  // ray table model of the proposal pass: the ray's intervals, the next one to propose, the
  // codes of the last proposal segment and the main pass points left over its intervals
  ref_proposal_ray prop_ray[NUM_SLOTS];
  int prop_next[NUM_SLOTS];
  bit prop_ended[NUM_SLOTS];
  bit in_main[NUM_SLOTS];
  bit main_first_due[NUM_SLOTS];
  prop_counts_t prop_codes[NUM_SLOTS];
  int prop_n[NUM_SLOTS];
  ref_main_point_t main_points[NUM_SLOTS][$];
  int main_next[NUM_SLOTS];
  int unsigned code_mode;
  int unsigned stop_percent;

  // the same rays again, for the lane counters with and without proposals
  geom_t replay_geom[$];
  logic [FIX_W-1:0] replay_near[$];
  int replay_next;
  bit replay_on;

  // the lane counter rays and traffic are drawn from a seed taken at the start, so that they do
  // not depend on how many cycles the earlier phases took and the figures of two designs compare
  int unsigned lane_seed;
  bit lane_reseed;

  // scene and dead slots
  ref_grid grid;
  bit full_grid;
  int unsigned kill_percent;
  longint total_pushed[NUM_SLOTS];
  longint total_received[NUM_SLOTS];
  longint seg_base[NUM_SLOTS];
  int unsigned ray_mode;
  int unsigned fixed_len;

  // phase settings
  bit traffic_on;
  logic [NUM_LANES-1:0] lane_on;
  bit long_rays;
  bit full_len;
  int unsigned slots_per_lane;
  int unsigned rays_left[NUM_LANES];
  int unsigned req_percent;
  int unsigned sample_ready_percent;
  int unsigned end_ready_percent;

  // counters
  longint cycle;
  longint last_progress;
  longint outstanding;
  longint errors;
  longint samples_checked;
  longint ends_checked;
  longint rays_started;
  longint rate_count;
  longint rate_lane_count[NUM_LANES];
  longint thread_issues[NUM_LANES][LaneThreads];
  bit rate_on;
  bit handshake_q;
  longint ends_empty;
  longint ends_ended;
  longint ends_full;
  longint ends_clamped;
  longint pos_low;
  longint pos_high;
  longint stalls_seen;
  longint contact_ends;
  longint contact_cut;
  longint kills;
  longint kills_cut;
  longint skips_seen;
  int lane_skips;
  longint block_skips;
  longint face_samples;
  int one_cell;
  int one_fine;
  int corner;
  longint corner_samples[8];
  longint both_retire;
  longint both_shown;
  longint one_walker_full;
  longint len_one;
  longint phase_points[NUM_LANES];
  longint phase_samples[NUM_LANES];
  longint total_points;
  longint phase_issue_cycles;
  longint prop_samples;
  longint main_samples;
  longint prop_ends_full_next;
  longint main_ends_empty;
  longint main_ends_contact_cut;
  longint main_skipped;
  longint rays_stopped;
  longint delta_saturated;
  bit cut_seen[4][5][8];

  function automatic logic [FIX_W-1:0] rand_fix();
    return FIX_W'($urandom());
  endfunction

  function automatic longint eff_dt();
    return (cfg.dt == '0) ? 1 : longint'(cfg.dt);
  endfunction

  function automatic logic [FIX_W-1:0] rand_dir();
    int unsigned pick;
    pick = $urandom_range(0, 15);
    case (pick)
      0: return 24'h800000;
      1: return 24'h7FFFFF;
      2: return '0;
      3: return rand_fix();
      default: return FIX_W'($urandom_range(0, 1 << 23) - (1 << 22));
    endcase
  endfunction

  // random geometry with the t range edge cases
  function automatic void gen_ray_t(output geom_t geom, output logic [FIX_W-1:0] t_near);
    longint dt;
    longint count;
    longint span;
    longint near;
    longint far;
    int unsigned mode;
    dt = eff_dt();
    for (int axis = 0; axis < 3; axis++) begin
      geom.org[axis] = ($urandom_range(0, 7) == 0) ? rand_fix() :
          FIX_W'($urandom_range(0, (1 << 19) - 1));
      geom.dir[axis] = rand_dir();
    end
    count = long_rays ? $urandom_range(64, 200) : $urandom_range(1, 30);
    span  = count * dt;
    near  = $urandom_range(0, 32'(TLimit));
    if (near + span > TLimit) begin
      near = (TLimit > span) ? TLimit - span : 0;
    end
    mode = long_rays ? 9 : $urandom_range(0, 9);
    case (mode)
      0: far = near;
      1: far = near + count * dt - 1;
      2: far = near + (count - 1) * dt;
      3: begin
        near = TLimit - $urandom_range(0, 3) * (dt > 4096 ? 4096 : dt);
        if (near < 0) near = 0;
        far = ($urandom_range(0, 1) == 0) ? TLimit : near + $urandom_range(0, 8);
      end
      4: begin
        far  = near;
        near = near + $urandom_range(1, 4);
      end
      default: far = near + $urandom_range(0, 32'(span));
    endcase
    if (far > TLimit) far = TLimit;
    if (near > TLimit) near = TLimit;
    geom.t_far = FIX_W'(far);
    t_near = FIX_W'(near);
  endfunction

  // a component on a cell face, or a fine or coarse cell width away from one
  function automatic logic [FIX_W-1:0] face_org();
    longint value;
    value = longint'($urandom_range(0, 63)) << 13;
    case ($urandom_range(
        0, 3
    ))
      0: value += 0;
      1: value += 1;
      2: value -= 1;
      default: value += $urandom_range(0, (1 << 13) - 1);
    endcase
    if (value < 0) value = 0;
    return FIX_W'(value);
  endfunction

  function automatic logic [FIX_W-1:0] box_dir();
    case ($urandom_range(
        0, 9
    ))
      0: return '0;
      1: return FIX_W'($urandom_range(0, 1023));
      2: return FIX_W'(-$urandom_range(0, 1023));
      3: return 24'h400000;
      4: return 24'hC00000;
      5: return FIX_W'($urandom_range(1024, 1 << 22));
      6: return FIX_W'(-$urandom_range(1024, 1 << 22));
      default: return FIX_W'($urandom_range(0, 1 << 23) - (1 << 22));
    endcase
  endfunction

  // rays through the box, t from zero to past the far face
  function automatic void gen_ray_box(output geom_t geom, output logic [FIX_W-1:0] t_near);
    longint far;
    longint near;
    int axes;
    for (int axis = 0; axis < 3; axis++) begin
      geom.org[axis] = ($urandom_range(0, 1) == 0) ? face_org() :
          FIX_W'($urandom_range(0, (1 << 19) - 1));
      geom.dir[axis] = box_dir();
    end
    // axis-parallel rays along a face or a fine boundary
    if ($urandom_range(0, 3) == 0) begin
      axes = $urandom_range(0, 2);
      for (int axis = 0; axis < 3; axis++) begin
        if (axis != axes) begin
          geom.dir[axis] = ($urandom_range(0, 1) == 0) ? '0 : FIX_W'($urandom_range(0, 1023));
          geom.org[axis] = face_org();
        end else begin
          geom.dir[axis] = ($urandom_range(0, 1) == 0) ? 24'h400000 : 24'hC00000;
        end
      end
    end
    near = $urandom_range(0, 1 << 17);
    far  = near + $urandom_range(0, 1 << 20);
    if ($urandom_range(0, 3) == 0) begin
      far = near + $urandom_range(0, 1 << 15);
    end
    if (far > TLimit) far = TLimit;
    geom.t_far = FIX_W'(far);
    t_near = FIX_W'(near);
  endfunction

  // along x through the middle of the occupied cell of GridFace; with DT 0x1000 every eighth
  // point lies on a coarse face, so the skip over the empty cells must end exactly on one
  function automatic void gen_ray_face(output geom_t geom, output logic [FIX_W-1:0] t_near);
    bit negative;
    negative = $urandom_range(0, 1) == 1;
    geom.org[0] = negative ? FIX_W'((1 << 19) - 1) : '0;
    geom.org[1] = FIX_W'((((one_cell / 16) % 16) << 15) + (1 << 14));
    geom.org[2] = FIX_W'(((one_cell / 256) << 15) + (1 << 14));
    geom.dir[0] = negative ? 24'hC00000 : 24'h400000;
    geom.dir[1] = '0;
    geom.dir[2] = '0;
    geom.t_far = FIX_W'((1 << 19) - 1);
    t_near = '0;
  endfunction

  function automatic void gen_ray(output geom_t geom, output logic [FIX_W-1:0] t_near);
    if (replay_on) begin
      if (replay_next < replay_geom.size()) begin
        geom   = replay_geom[replay_next];
        t_near = replay_near[replay_next];
      end else begin
        gen_ray_box(geom, t_near);
        fill_recip(geom);
        replay_geom.push_back(geom);
        replay_near.push_back(t_near);
      end
      replay_next++;
      return;
    end
    if (ray_mode == 0) begin
      gen_ray_t(geom, t_near);
    end else if (ray_mode == 2) begin
      gen_ray_aimed(geom, t_near);
    end else if (ray_mode == 3) begin
      gen_ray_face(geom, t_near);
    end else begin
      gen_ray_box(geom, t_near);
    end
    fill_recip(geom);
  endfunction

  task automatic error_msg(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  task automatic clear_state();
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      exp_samples[slot].delete();
      exp_end_valid[slot] = 1'b0;
      total_pushed[slot] = 0;
      total_received[slot] = 0;
      seg_base[slot] = 0;
      ray_active[slot] = 1'b0;
      ray_waiting[slot] = 1'b0;
      in_main[slot] = 1'b0;
      main_first_due[slot] = 1'b0;
    end
    outstanding = 0;
    dead_model  = '0;
  endtask

  task automatic check_sample(sample_t got);
    sample_t want;
    samples_checked++;
    if (exp_samples[got.slot].size() == 0) begin
      error_msg($sformatf("unexpected sample slot %0d idx %0d t %0h", got.slot, got.idx, got.t));
      return;
    end
    want = exp_samples[got.slot].pop_front();
    total_received[got.slot]++;
    outstanding--;
    if (got !== want) begin
      error_msg($sformatf(
                "sample slot %0d: got idx %0d head %0b t %0h delta %0h pos %0h %0h %0h, want idx %0d head %0b t %0h delta %0h pos %0h %0h %0h",
                got.slot,
                got.idx,
                got.head,
                got.t,
                got.delta,
                got.pos[0],
                got.pos[1],
                got.pos[2],
                want.idx,
                want.head,
                want.t,
                want.delta,
                want.pos[0],
                want.pos[1],
                want.pos[2]
                ));
    end
    if (want.head) prop_samples++;
    else if (cfg.proposal) main_samples++;
    if (want.delta == '1) delta_saturated++;
    if ((ray_mode == 3) && (want.pos[0][19:0] == '0)) face_samples++;
    if ((ray_mode == 2) && (corner < 8)) corner_samples[corner]++;
    for (int axis = 0; axis < 3; axis++) begin
      if (want.pos[axis] == '0) pos_low++;
      if (want.pos[axis] == '1) pos_high++;
    end
  endtask

  task automatic check_end(int lane, seg_end_t got);
    seg_end_t want;
    int unsigned sent;
    ends_checked++;
    if (32'(got.slot[LANE_W-1:0]) != lane) begin
      error_msg($sformatf("segment end of slot %0d on lane %0d", got.slot, lane));
    end
    if (!exp_end_valid[got.slot]) begin
      error_msg($sformatf("unexpected segment end slot %0d", got.slot));
      return;
    end
    want = exp_end[got.slot];
    exp_end_valid[got.slot] = 1'b0;
    outstanding--;
    ray_waiting[got.slot] = 1'b0;
    // a dead slot ends with the samples it has sent, a prefix of the expected ones
    if (dead_model[got.slot]) begin
      longint seen;
      seen = total_received[got.slot] - seg_base[got.slot];
      if (seen < 0) seen = 0;
      if ((int'(got.count) > int'(want.count)) || (longint'(got.count) < seen)) begin
        error_msg($sformatf(
                  "dead slot %0d: n %0d outside %0d..%0d", got.slot, got.count, seen, want.count));
      end else begin
        while (total_pushed[got.slot] > seg_base[got.slot] + longint'(got.count)) begin
          void'(exp_samples[got.slot].pop_back());
          total_pushed[got.slot]--;
          outstanding--;
        end
        if (got.count < want.count) kills_cut++;
      end
      ray_active[got.slot] = 1'b0;
      dead_model[got.slot] = 1'b0;
      return;
    end
    // the next t of a ray that has ended, and the cursor t of a main segment, are not used
    if (want.ended || (cfg.proposal && !want.proposal)) begin
      got.next_t = want.next_t;
    end
    if (got !== want) begin
      error_msg($sformatf(
                "segment end slot %0d: got proposal %0b n %0d next %0h ended %0b done %0b contact %0b, want proposal %0b n %0d next %0h ended %0b done %0b contact %0b",
                got.slot,
                got.proposal,
                got.count,
                got.next_t,
                got.ended,
                got.done,
                got.contact,
                want.proposal,
                want.count,
                want.next_t,
                want.ended,
                want.done,
                want.contact
                ));
    end
    if (cfg.proposal) begin
      next_pass(int'(got.slot), want);
      return;
    end
    if (want.count == '0) ends_empty++;
    if (want.ended) ends_ended++;
    if (want.count == CNT_W'(SEG_MAX)) ends_full++;
    if (want.count == CNT_W'(1)) len_one++;
    if (want.next_t == '1) ends_clamped++;
    if (want.contact) contact_ends++;
    ray_next_t[got.slot] = want.next_t;
    if (want.ended) begin
      ray_active[got.slot] = 1'b0;
    end
  endtask

  task automatic accept_req(march_req_t taken);
    ref_segment seg;
    int slot;
    slot = int'(taken.slot);
    if (exp_end_valid[slot]) begin
      error_msg($sformatf("second segment of slot %0d accepted", slot));
    end
    if (cfg.proposal) begin
      accept_pass(taken);
      return;
    end
    if (taken.first) begin
      ray_prev_occ[slot] = 1'b0;
    end
    seg = ref_march(
        grid,
        taken.slot,
        ray_geom[slot],
        taken.t_start,
        ray_prev_occ[slot],
        int'(taken.len),
        int'(cfg.contact),
        cfg.dt
    );
    // with every cell occupied the samples are exactly the uniform grid points
    if (full_grid) begin
      int uniform;
      uniform = ref_uniform_count(ray_geom[slot], taken.t_start, cfg.dt);
      if ((seg.samples.size() > uniform) || (!seg.seg_end.ended && seg.samples.size() == 0)) begin
        error_msg(
            $sformatf(
            "reference: full grid gives %0d of %0d uniform points", seg.samples.size(), uniform));
      end
      foreach (seg.samples[i]) begin
        if (longint'(seg.samples[i].t) != longint'(taken.t_start) + i * eff_dt()) begin
          error_msg("reference: full grid sample off the uniform points");
        end
      end
    end
    if ((int'(seg.seg_end.count) < int'(taken.len)) && !seg.seg_end.ended) begin
      contact_cut++;
    end
    ray_prev_occ[slot] = seg.prev_occupied;
    seg_base[slot] = total_pushed[slot];
    foreach (seg.samples[i]) begin
      exp_samples[slot].push_back(seg.samples[i]);
      total_pushed[slot]++;
    end
    exp_end[slot] = seg.seg_end;
    exp_end_valid[slot] = 1'b1;
    outstanding += seg.samples.size() + 1;
  endtask

  // codes of the proposal segment, with anything above its count, which the marcher ignores
  function automatic prop_counts_t main_counts(int slot);
    prop_counts_t counts;
    counts = prop_codes[slot];
    if ($urandom_range(0, 3) == 0) begin
      for (int index = prop_n[slot]; index < SEG_MAX; index++) begin
        counts[index] = PROP_COUNT_W'($urandom_range(0, 7));
      end
    end
    return counts;
  endfunction

  function automatic int pick_code();
    int top;
    top = int'(cfg.prop_p) + 1;
    case (code_mode)
      0: return top;
      1: return ($urandom_range(0, 3) == 0) ? 0 : $urandom_range(1, top);
      default: begin
        case ($urandom_range(
            0, 3
        ))
          0: return 0;
          1: return top;
          default: return $urandom_range(0, top);
        endcase
      end
    endcase
  endfunction

  // the samples and end of a segment with the proposal pass on, from the model's intervals
  task automatic accept_pass(march_req_t taken);
    int slot;
    int n;
    int limit;
    bit contact;
    seg_end_t want;
    slot = int'(taken.slot);
    want = '0;
    want.slot = taken.slot;
    n = 0;
    contact = 1'b0;
    if (taken.proposal) begin
      if (taken.first) begin
        prop_ray[slot] = ref_proposal_walk(grid, taken.slot, ray_geom[slot], taken.t_start,
                                           int'(cfg.prop_p), cfg.dt);
        prop_next[slot] = 0;
      end
      while ((n < int'(taken.len)) && (prop_next[slot] < prop_ray[slot].intervals.size())) begin
        exp_samples[slot].push_back(prop_ray[slot].proposal_sample(prop_next[slot], n));
        contact |= prop_ray[slot].intervals[prop_next[slot]].contact;
        prop_next[slot]++;
        n++;
      end
      prop_n[slot] = n;
      want.proposal = 1'b1;
      want.ended = prop_next[slot] == prop_ray[slot].intervals.size();
      prop_ended[slot] = want.ended;
      if (!want.ended) begin
        want.next_t =
            FIX_W'(prop_ray[slot].t_of(prop_ray[slot].intervals[prop_next[slot]].anchor_k));
        if (n == int'(taken.len)) prop_ends_full_next++;
      end
    end else begin
      ref_main_point_t last;
      limit = int'(taken.len);
      while ((n < limit) && (main_next[slot] < main_points[slot].size())) begin
        ref_main_point_t point;
        point = main_points[slot][main_next[slot]];
        main_next[slot]++;
        if (!point.occupied) begin
          continue;
        end
        if (point.contact && !contact) begin
          contact = 1'b1;
          if ((cfg.contact != 0) && (n + int'(cfg.contact) < limit)) begin
            limit = n + int'(cfg.contact);
            main_ends_contact_cut++;
          end
        end
        exp_samples[slot].push_back(ref_main_sample(prop_ray[slot], point, n));
        last = point;
        n++;
      end
      want.done = main_next[slot] == main_points[slot].size();
      if (!want.done && (n > 0)) begin
        cut_seen[cfg.prop_p][last.code][last.i] = 1'b1;
      end
      if (n == 0) main_ends_empty++;
    end
    want.count = CNT_W'(n);
    want.contact = contact;
    seg_base[slot] = total_pushed[slot];
    total_pushed[slot] += n;
    exp_end[slot] = want;
    exp_end_valid[slot] = 1'b1;
    outstanding += n + 1;
  endtask

  // the ray table's choice of the slot's next segment, once its end has arrived
  task automatic next_pass(int slot, seg_end_t got);
    bit any;
    if (got.proposal) begin
      ray_next_t[slot] = got.next_t;
      any = 1'b0;
      prop_codes[slot] = '0;
      main_points[slot].delete();
      main_next[slot] = 0;
      for (int index = 0; index < prop_n[slot]; index++) begin
        prop_codes[slot][index] = PROP_COUNT_W'(pick_code());
        ref_main_points(prop_ray[slot], prop_next[slot] - prop_n[slot] + index,
                        int'(prop_codes[slot][index]), main_points[slot]);
        any |= prop_codes[slot][index] != '0;
      end
      if (any) begin
        in_main[slot] = 1'b1;
        main_first_due[slot] = 1'b1;
        return;
      end
      if (prop_n[slot] != 0) main_skipped++;
    end else if (!got.done) begin
      return;
    end
    in_main[slot] = 1'b0;
    if (prop_ended[slot]) begin
      ray_active[slot] = 1'b0;
    end else if ($urandom_range(0, 99) < stop_percent) begin
      ray_active[slot] = 1'b0;
      rays_stopped++;
    end
  endtask

  // pick a slot of the lane and build its next request; like the ray table, a slot is continued
  // or reused only once every sample of its last segment has arrived, because a segment end may
  // leave the marcher ahead of its samples
  function automatic bit build_req(int lane, output march_req_t built);
    for (int attempt = 0; attempt < 8; attempt++) begin
      int slot;
      slot = 4 * $urandom_range(0, slots_per_lane - 1) + lane;
      if (exp_samples[slot].size() != 0) begin
        continue;
      end
      built.slot = SLOT_W'(slot);
      built.len = (fixed_len != 0) ? CNT_W'(fixed_len) :
          full_len ? CNT_W'(SEG_MAX) : CNT_W'($urandom_range(1, SEG_MAX));
      built.proposal = cfg.proposal;
      built.main_first = 1'b0;
      built.counts = cfg.proposal ? prop_counts_t'({$urandom()}) : '0;
      if (ray_active[slot] && !ray_waiting[slot]) begin
        built.first = 1'b0;
        if (dead_model[slot]) begin
          continue;
        end
        built.t_start = ray_next_t[slot];
        if (cfg.proposal && in_main[slot]) begin
          built.proposal = 1'b0;
          built.t_start  = '0;
          if (main_first_due[slot]) begin
            built.main_first = 1'b1;
            built.counts = main_counts(slot);
            main_first_due[slot] = 1'b0;
          end
        end
        built.geom = {
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom()
        };
        ray_waiting[slot] = 1'b1;
        return 1'b1;
      end
      if (!ray_active[slot] && (rays_left[lane] != 0)) begin
        gen_ray(built.geom, built.t_start);
        built.first = 1'b1;
        in_main[slot] = 1'b0;
        ray_geom[slot] = built.geom;
        ray_active[slot] = 1'b1;
        ray_waiting[slot] = 1'b1;
        rays_left[lane]--;
        rays_started++;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // monitor and ray table, sampling before the edge and driving with nonblocking writes
  always @(posedge clk) begin
    cycle++;
    if (lane_reseed) begin
      process::self().srandom(lane_seed + 1);
      lane_reseed = 1'b0;
    end
    if (cycle > CycleLimit) begin
      $fatal(1, "cycle limit reached");
    end
    if (!rst_n) begin
      clear_state();
      handshake_q = 1'b0;
      req_valid <= '0;
      slot_dead <= '0;
      sample_ready <= 1'b0;
      end_ready <= '0;
      last_progress = cycle;
    end else begin
      if (idle !== (outstanding == 0)) begin
        error_msg($sformatf("idle %b with %0d items outstanding", idle, outstanding));
      end
      // the strobe follows the handshake by one cycle
      if (perf_emitted !== handshake_q) begin
        error_msg("perf_emitted does not follow the sample handshake");
      end
      handshake_q = sample_valid && sample_ready;

      // lane counters, one cycle behind the walkers
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if ((perf_lane[lane].cycle == LANE_CYCLE_ISSUE)
            !== ((perf_lane[lane].points != '0) || (perf_lane[lane].skips != '0))) begin
          error_msg($sformatf(
                    "lane %0d in state %s with %0d points and %0d skips",
                    lane,
                    perf_lane[lane].cycle.name(),
                    perf_lane[lane].points,
                    perf_lane[lane].skips
                    ));
        end
        phase_points[lane] += longint'(perf_lane[lane].points);
        if (perf_lane[lane].cycle == LANE_CYCLE_ISSUE) phase_issue_cycles++;
        total_points += longint'(perf_lane[lane].points);
      end
      if (sample_valid && sample_ready) begin
        phase_samples[sample.slot[LANE_W-1:0]]++;
      end

      if (sample_valid && !sample_ready) stalls_seen++;
      if (rate_on && sample_valid && sample_ready) begin
        rate_count++;
        rate_lane_count[sample.slot[LANE_W-1:0]]++;
      end

      if (sample_valid && sample_ready) begin
        check_sample(sample);
        last_progress = cycle;
      end
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (end_valid[lane] && end_ready[lane]) begin
          check_end(lane, seg_end[lane]);
          last_progress = cycle;
        end
      end
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (req_valid[lane] && req_ready[lane]) begin
          accept_req(held_req[lane]);
          last_progress = cycle;
        end
      end

      if ((outstanding != 0) && (cycle - last_progress > WatchdogCycles)) begin
        $fatal(1, "watchdog: no progress for %0d cycles, %0d items outstanding", WatchdogCycles,
               outstanding);
      end

      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (req_valid[lane] && !req_ready[lane]) begin
          continue;
        end
        if (traffic_on && lane_on[lane] && ($urandom_range(0, 99) < req_percent)) begin
          march_req_t built;
          if (build_req(lane, built)) begin
            held_req[lane] = built;
            req[lane] <= built;
            req_valid[lane] <= 1'b1;
            continue;
          end
        end
        req_valid[lane] <= 1'b0;
      end
      // a slot dies at a random point of its segment and is never continued
      if ((kill_percent != 0) && ($urandom_range(0, 999) < kill_percent)) begin
        int slot;
        slot = $urandom_range(0, NUM_SLOTS - 1);
        if (exp_end_valid[slot] && !dead_model[slot]) begin
          dead_model[slot] = 1'b1;
          kills++;
        end
      end
      if (rate_on) begin
        for (int th = 0; th < WalkThreads; th++) begin
          `TB_THREAD_ISSUES(0, 0)
          `TB_THREAD_ISSUES(0, 1)
          `TB_THREAD_ISSUES(1, 0)
          `TB_THREAD_ISSUES(1, 1)
          `TB_THREAD_ISSUES(2, 0)
          `TB_THREAD_ISSUES(2, 1)
          `TB_THREAD_ISSUES(3, 0)
          `TB_THREAD_ISSUES(3, 1)
        end
      end
      lane_skips =
      `TB_SKIP(0, 0)
      +
      `TB_SKIP(0, 1)
      +
      `TB_SKIP(1, 0)
      +
      `TB_SKIP(1, 1)
      +
      `TB_SKIP(2, 0)
      +
      `TB_SKIP(2, 1)
      +
      `TB_SKIP(3, 0)
      +
      `TB_SKIP(3, 1);
      block_skips +=
      `TB_BLOCK_SKIP(0, 0)
      +
      `TB_BLOCK_SKIP(0, 1)
      +
      `TB_BLOCK_SKIP(1, 0)
      +
      `TB_BLOCK_SKIP(1, 1)
      +
      `TB_BLOCK_SKIP(2, 0)
      +
      `TB_BLOCK_SKIP(2, 1)
      +
      `TB_BLOCK_SKIP(3, 0)
      +
      `TB_BLOCK_SKIP(3, 1);
      if (lane_skips != 0) begin
        skips_seen++;
      end
      both_retire +=
      `TB_LANE_BOTH(0, walk_retire_valid)
      +
      `TB_LANE_BOTH(1, walk_retire_valid)
      +
      `TB_LANE_BOTH(2, walk_retire_valid)
      +
      `TB_LANE_BOTH(3, walk_retire_valid);
      both_shown +=
      `TB_LANE_BOTH(0, walk_sample_valid)
      +
      `TB_LANE_BOTH(1, walk_sample_valid)
      +
      `TB_LANE_BOTH(2, walk_sample_valid)
      +
      `TB_LANE_BOTH(3, walk_sample_valid);
      one_walker_full +=
      `TB_LANE_SPLIT(0)
      +
      `TB_LANE_SPLIT(1)
      +
      `TB_LANE_SPLIT(2)
      +
      `TB_LANE_SPLIT(3);
      slot_dead <= dead_model;
      sample_ready <= $urandom_range(0, 99) < sample_ready_percent;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        end_ready[lane] <= $urandom_range(0, 99) < end_ready_percent;
      end
    end
  end

  function automatic bit rays_done();
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (rays_left[lane] != 0) return 1'b0;
    end
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (ray_active[slot]) return 1'b0;
    end
    return outstanding == 0;
  endfunction

  task automatic set_proposal(bit on, int p);
    @(negedge clk);
    cfg.proposal = on;
    cfg.prop_p   = PROP_P_W'(p);
    repeat (2) @(negedge clk);
  endtask

  task automatic set_dt(logic [FIX_W-1:0] dt);
    @(negedge clk);
    cfg.dt = dt;
    repeat (2) @(negedge clk);
  endtask

  task automatic start_phase(int unsigned rays, int unsigned slots, int unsigned req_p,
                             int unsigned sample_p, int unsigned end_p);
    @(negedge clk);
    slots_per_lane = slots;
    req_percent = req_p;
    sample_ready_percent = sample_p;
    end_ready_percent = end_p;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      rays_left[lane] = rays;
      phase_points[lane] = 0;
      phase_samples[lane] = 0;
    end
    phase_issue_cycles = 0;
    traffic_on = 1'b1;
  endtask

  task automatic finish_phase(string name);
    while (!rays_done()) begin
      @(negedge clk);
    end
    traffic_on = 1'b0;
    repeat (4) @(negedge clk);
    if (!idle) begin
      error_msg($sformatf("%s: not idle after the drain", name));
    end
    // every sample is a grid point that its lane examined
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (phase_points[lane] < phase_samples[lane]) begin
        error_msg($sformatf(
                  "%s: lane %0d examined %0d grid points and sent %0d samples",
                  name,
                  lane,
                  phase_points[lane],
                  phase_samples[lane]
                  ));
      end
    end
    $display("phase %s done at cycle %0d: %0d samples, %0d segment ends checked", name, cycle,
             samples_checked, ends_checked);
  endtask

  task automatic pulse_reset();
    @(negedge clk);
    rst_n = 1'b0;
    traffic_on = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  function automatic logic [FIX_W-1:0] pick_dt();
    case ($urandom_range(
        0, 7
    ))
      0: return '0;
      1: return FIX_W'(1);
      2: return '1;
      3: return 24'h800000;
      4: return FIX_W'($urandom_range(1, 16));
      5: return rand_fix();
      default: return FIX_W'($urandom_range(1, 1 << 16));
    endcase
  endfunction

  task automatic random_phase(int unsigned number);
    int unsigned slots;
    set_dt((ray_mode != 0) ? FIX_W'($urandom_range(64, 8192)) : pick_dt());
    long_rays = 1'b0;
    full_len = $urandom_range(0, 3) == 0;
    slots = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 3) : $urandom_range(4, 256);
    start_phase($urandom_range(20, 60), slots, $urandom_range(5, 100), $urandom_range(10, 100),
                $urandom_range(5, 100));
    finish_phase($sformatf("random %0d dt %0h", number, cfg.dt));
  endtask

  // occupancy patterns
  typedef enum int {
    GridEmpty,
    GridFull,
    GridOneFine,
    GridSparse,
    GridChecker,
    GridBlocks,
    GridCorner,
    GridFace
  } grid_kind_e;


  function automatic void make_grid(grid_kind_e kind);
    grid.clear();
    case (kind)
      GridEmpty: ;
      GridFull: begin
        for (int c = 0; c < 4096; c++) begin
          grid.coarse[c] = 1'b1;
          grid.fine[c]   = '1;
        end
      end
      GridOneFine: begin
        one_cell = $urandom_range(0, 4095);
        one_fine = $urandom_range(0, 63);
        grid.coarse[one_cell] = 1'b1;
        grid.fine[one_cell][one_fine] = 1'b1;
        // a fine word with no coarse bit and a coarse bit with no fine word stay empty
        grid.fine[(one_cell+1)%4096] = '1;
        grid.coarse[(one_cell+7)%4096] = 1'b1;
      end
      // one fine cell at the given corner of its coarse cell
      GridCorner: begin
        one_cell = $urandom_range(0, 4095);
        one_fine = 3 * (corner & 1) + 12 * ((corner >> 1) & 1) + 48 * ((corner >> 2) & 1);
        grid.coarse[one_cell] = 1'b1;
        grid.fine[one_cell][one_fine] = 1'b1;
      end
      // one occupied coarse cell far from the origin face, for rays along x
      GridFace: begin
        one_cell = 12 + 16 * $urandom_range(0, 15) + 256 * $urandom_range(0, 15);
        grid.coarse[one_cell] = 1'b1;
        grid.fine[one_cell] = '1;
      end
      GridSparse: begin
        for (int c = 0; c < 4096; c++) begin
          grid.coarse[c] = $urandom_range(0, 99) < 25;
          case ($urandom_range(
              0, 5
          ))
            0: grid.fine[c] = '0;
            1: grid.fine[c] = '1;
            2: grid.fine[c] = 64'(1) << $urandom_range(0, 63);
            default: grid.fine[c] = {$urandom(), $urandom()} & {$urandom(), $urandom()};
          endcase
        end
      end
      // whole empty blocks of 4^3 coarse cells beside sparse ones
      GridBlocks: begin
        bit block_used[64];
        for (int b = 0; b < 64; b++) begin
          block_used[b] = $urandom_range(0, 99) < 30;
        end
        for (int c = 0; c < 4096; c++) begin
          int b;
          b = ((c % 16) / 4) + 4 * (((c / 16) % 16) / 4) + 16 * ((c / 256) / 4);
          grid.coarse[c] = block_used[b] && ($urandom_range(0, 99) < 20);
          grid.fine[c] = ($urandom_range(0, 3) == 0) ? '1 : {$urandom(), $urandom()};
        end
      end
      GridChecker: begin
        for (int c = 0; c < 4096; c++) begin
          grid.coarse[c] = ((c ^ (c >> 4) ^ (c >> 8)) & 1) != 0;
          grid.fine[c]   = 64'h6996_9669_9669_6996;
        end
      end
      default:   ;
    endcase
    full_grid = kind == GridFull;
  endfunction

  // occupancy beats into every copy, only while idle
  task automatic occupancy_load(grid_kind_e kind);
    make_grid(kind);
    for (int beat = 0; beat < SCENE_COARSE_BEATS + SCENE_FINE_BEATS; beat++) begin
      @(negedge clk);
      occ_wr_valid = 1'b1;
      occ_wr.fine  = beat >= SCENE_COARSE_BEATS;
      if (beat < SCENE_COARSE_BEATS) begin
        occ_wr.addr = OCC_ADDR_W'(beat);
        occ_wr.data = grid.coarse_beat(beat);
      end else begin
        occ_wr.addr = OCC_ADDR_W'(beat - SCENE_COARSE_BEATS);
        occ_wr.data = grid.fine_beat(beat - SCENE_COARSE_BEATS);
      end
    end
    @(negedge clk);
    occ_wr_valid = 1'b0;
    @(negedge clk);
`ifndef FTB_ASAP7_MACROS
    for (int beat = 0; beat < SCENE_COARSE_BEATS; beat++) begin
      if (!
          `TB_COARSE_MATCH(0, 0, beat)
          || !
          `TB_COARSE_MATCH(0, 1, beat)
          || !
          `TB_COARSE_MATCH(1, 0, beat)
          || !
          `TB_COARSE_MATCH(1, 1, beat)
          || !
          `TB_COARSE_MATCH(2, 0, beat)
          || !
          `TB_COARSE_MATCH(2, 1, beat)
          || !
          `TB_COARSE_MATCH(3, 0, beat)
          || !
          `TB_COARSE_MATCH(3, 1, beat)
          ) begin
        error_msg($sformatf("coarse occupancy word %0d not written into every copy", beat));
      end
    end
`endif
    $display("occupancy %s loaded at cycle %0d", kind.name(), cycle);
  endtask

  // rays from inside the box aimed at the centre of the one occupied fine cell
  function automatic void aim_rays();
    ray_mode = 2;
  endfunction

  function automatic void gen_ray_aimed(output geom_t geom, output logic [FIX_W-1:0] t_near);
    longint target[3];
    longint delta[3];
    longint largest;
    int cell_of[3];
    int fine[3];
    cell_of[0] = one_cell % 16;
    cell_of[1] = (one_cell / 16) % 16;
    cell_of[2] = one_cell / 256;
    fine[0] = one_fine % 4;
    fine[1] = (one_fine / 4) % 4;
    fine[2] = one_fine / 16;
    largest = 1;
    for (int axis = 0; axis < 3; axis++) begin
      target[axis] = (longint'(cell_of[axis]) << 15) + (longint'(fine[axis]) << 13) + (1 << 12);
      geom.org[axis] = FIX_W'($urandom_range(0, (1 << 19) - 1));
      delta[axis] = target[axis] - longint'(geom.org[axis]);
      if (delta[axis] > largest) largest = delta[axis];
      if (-delta[axis] > largest) largest = -delta[axis];
    end
    for (int axis = 0; axis < 3; axis++) begin
      geom.dir[axis] = FIX_W'((delta[axis] <<< 22) / largest);
    end
    t_near = FIX_W'($urandom_range(0, 1 << 12));
    geom.t_far = FIX_W'((1 << 20) + $urandom_range(0, 1 << 18));
  endfunction

  task automatic corner_check(string name, longint value);
    if (value == 0) begin
      error_msg($sformatf("case never reached: %s", name));
    end
  endtask

  initial begin
    lane_seed = $urandom();
    lane_reseed = 1'b0;
    cycle = 0;
    errors = 0;
    samples_checked = 0;
    ends_checked = 0;
    rays_started = 0;
    rate_on = 1'b0;
    rate_count = 0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      rate_lane_count[lane] = 0;
    end
    ends_empty = 0;
    ends_ended = 0;
    ends_full = 0;
    ends_clamped = 0;
    pos_low = 0;
    pos_high = 0;
    stalls_seen = 0;
    contact_ends = 0;
    contact_cut = 0;
    kills = 0;
    kills_cut = 0;
    skips_seen = 0;
    block_skips = 0;
    face_samples = 0;
    corner = 8;
    corner_samples = '{default: 0};
    both_retire = 0;
    both_shown = 0;
    one_walker_full = 0;
    len_one = 0;
    phase_points = '{default: 0};
    phase_samples = '{default: 0};
    total_points = 0;
    prop_samples = 0;
    main_samples = 0;
    prop_ends_full_next = 0;
    main_ends_empty = 0;
    main_ends_contact_cut = 0;
    main_skipped = 0;
    rays_stopped = 0;
    delta_saturated = 0;
    cut_seen = '{default: 1'b0};
    code_mode = 0;
    stop_percent = 0;
    replay_on = 1'b0;
    replay_next = 0;
    phase_issue_cycles = 0;
    kill_percent = 0;
    ray_mode = 0;
    fixed_len = 0;
    full_grid = 1'b0;
    grid = new();
    dead_model = '0;
    slot_dead = '0;
    traffic_on = 1'b0;
    lane_on = '1;
    long_rays = 1'b0;
    full_len = 1'b0;
    cfg = '0;
    occ_wr_valid = 1'b0;
    occ_wr = '0;
    req_valid = '0;
    req = '0;
    sample_ready = 1'b0;
    end_ready = '0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // every cell occupied: the samples are the uniform grid points
    occupancy_load(GridFull);
    set_dt('0);
    start_phase(40, 8, 100, 100, 100);
    finish_phase("full grid, dt zero");
    set_dt('1);
    start_phase(40, 64, 70, 50, 50);
    finish_phase("full grid, dt max");
    set_dt(FIX_W'(1));
    start_phase(30, 1, 100, 30, 30);
    finish_phase("full grid, one slot per lane");
    set_dt(FIX_W'(12'h800));
    ray_mode = 1;
    cfg.contact = 4'd2;
    start_phase(40, 32, 100, 80, 80);
    finish_phase("full grid, box rays, contact two");
    cfg.contact = '0;

    // nothing occupied: every segment is empty
    occupancy_load(GridEmpty);
    for (int round = 0; round < 2; round++) begin
      ray_mode = round;
      set_dt(round == 0 ? pick_dt() : FIX_W'($urandom_range(256, 4096)));
      start_phase(60, 32, 100, 100, 100);
      finish_phase($sformatf("empty grid, ray mode %0d", ray_mode));
    end

    // one fine cell, rays aimed through it and at random
    occupancy_load(GridOneFine);
    for (int round = 0; round < 3; round++) begin
      ray_mode = (round == 0) ? 1 : 2;
      set_dt(FIX_W'($urandom_range(256, 2048)));
      cfg.contact = 4'($urandom_range(0, 8));
      start_phase(60, 32, 100, 100, 100);
      finish_phase($sformatf("one fine cell, ray mode %0d", ray_mode));
    end

    // one fine cell at each corner of its coarse cell
    for (corner = 0; corner < 8; corner++) begin
      occupancy_load(GridCorner);
      ray_mode = 2;
      set_dt(FIX_W'($urandom_range(256, 1024)));
      cfg.contact = 4'($urandom_range(0, 3));
      start_phase(24, 32, 100, 100, 100);
      finish_phase($sformatf("fine cell at corner %0d", corner));
    end

    // skips over empty blocks and cells that end on a coarse face
    occupancy_load(GridFace);
    ray_mode = 3;
    set_dt(FIX_W'(16'h1000));
    cfg.contact = 4'd2;
    start_phase(60, 32, 100, 100, 100);
    finish_phase("skip onto a face");

    // sparse and checkered grids, face and axis-parallel rays, segment lengths and contact counts
    for (int round = 0; round < 12; round++) begin
      occupancy_load((round % 3 == 2) ? GridChecker : ((round % 3 == 1) ? GridBlocks : GridSparse));
      ray_mode = 1;
      set_dt(FIX_W'($urandom_range(64, 8192)));
      case (round % 4)
        0: begin
          fixed_len   = 1;
          cfg.contact = 4'($urandom_range(0, 8));
        end
        1: begin
          fixed_len   = 8;
          cfg.contact = 4'd1;
        end
        2: begin
          fixed_len   = 8;
          cfg.contact = 4'd8;
        end
        default: begin
          fixed_len   = 0;
          cfg.contact = 4'($urandom_range(0, 15));
        end
      endcase
      start_phase($urandom_range(30, 80), $urandom_range(1, 64), $urandom_range(30, 100),
                  $urandom_range(20, 100), $urandom_range(20, 100));
      finish_phase($sformatf(
                   "grid round %0d, length %0d, contact %0d", round, fixed_len, cfg.contact));
    end
    fixed_len = 0;

    // slots killed in mid-segment
    occupancy_load(GridSparse);
    ray_mode = 1;
    set_dt(FIX_W'(12'h400));
    cfg.contact  = 4'd2;
    kill_percent = 40;
    start_phase(150, 32, 100, 60, 60);
    finish_phase("dead slots");
    kill_percent = 0;

    // random rays against a random grid
    for (int phase = 0; phase < RandomPhases; phase++) begin
      if (phase % 20 == 0) begin
        occupancy_load((phase == 0) ? GridBlocks : GridSparse);
      end
      ray_mode = $urandom_range(0, 1);
      cfg.contact = 4'($urandom_range(0, 9));
      random_phase(phase);
    end

    // full rate with every lane busy, threads taken in turn
    occupancy_load(GridFull);
    cfg.contact = '0;
    ray_mode = 0;
    set_dt(FIX_W'($urandom_range(1, 4096)));
    long_rays = 1'b1;
    full_len  = 1'b1;
    start_phase(1000, 64, 100, 100, 100);
    repeat (RateWarmup) @(negedge clk);
    thread_issues = '{default: 0};
    rate_on = 1'b1;
    repeat (RateWindow) @(negedge clk);
    rate_on = 1'b0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      rays_left[lane] = 0;
    end
    if (rate_count != RateWindow) begin
      error_msg($sformatf("rate: %0d samples in %0d cycles", rate_count, RateWindow));
    end else begin
      $display("rate: %0d samples in %0d cycles", rate_count, RateWindow);
    end
    // every lane stays busy, so the round robin shares the port evenly
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if ((rate_lane_count[lane] < RateWindow / NUM_LANES - 4)
          || (rate_lane_count[lane] > RateWindow / NUM_LANES + 4)) begin
        error_msg($sformatf(
                  "rate: lane %0d got %0d of %0d samples", lane, rate_lane_count[lane], rate_count
                  ));
      end
    end
    // a fixed priority would leave the upper threads of a lane without issues
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int th = 0; th < LaneThreads; th++) begin
        if (thread_issues[lane][th] < RateWindow / NUM_LANES / LaneThreads / 2) begin
          error_msg(
              $sformatf(
              "rate: lane %0d thread %0d issued only %0d points", lane, th, thread_issues[lane][th]
              ));
        end
      end
    end
    finish_phase("rate");

    // one lane alone
    begin
      int unsigned lane;
      lane = $urandom_range(0, NUM_LANES - 1);
      lane_on = '0;
      lane_on[lane] = 1'b1;
      start_phase(1000, 64, 100, 100, 100);
      rays_left = '{default: 0};
      rays_left[lane] = 1000;
      repeat (RateWarmup) @(negedge clk);
      rate_count = 0;
      rate_on = 1'b1;
      repeat (RateWindow) @(negedge clk);
      rate_on = 1'b0;
      rays_left[lane] = 0;
      if (rate_count < LaneRateFloor * RateWindow / 100) begin
        error_msg($sformatf(
                  "lane %0d alone: %0d samples in %0d cycles", lane, rate_count, RateWindow));
      end else begin
        $display("lane %0d alone: %0d samples in %0d cycles", lane, rate_count, RateWindow);
      end
      finish_phase("one lane");
      lane_on = '1;
    end
    long_rays = 1'b0;
    full_len  = 1'b0;

    // reset in the middle of traffic
    occupancy_load(GridSparse);
    for (int round = 0; round < 3; round++) begin
      ray_mode = 1;
      set_dt(FIX_W'($urandom_range(64, 4096)));
      start_phase(1000, 128, 80, 60, 60);
      repeat ($urandom_range(50, 1500)) @(negedge clk);
      pulse_reset();
      $display("reset at cycle %0d", cycle);
      random_phase(100 + round);
    end

    // proposal pass at every P, with main segments cut at every point of an interval
    for (int p = 0; p < 4; p++) begin
      set_proposal(1'b1, p);
      stop_percent = 10;
      occupancy_load(GridFull);
      ray_mode  = 1;
      code_mode = 2;
      set_dt(FIX_W'($urandom_range(256, 4096)));
      cfg.contact = 4'($urandom_range(0, 3));
      start_phase(40, 32, 100, 80, 80);
      finish_phase($sformatf("proposal P %0d, full grid, contact %0d", p, cfg.contact));
      for (int round = 0; round < 6; round++) begin
        occupancy_load(
            (round % 3 == 2) ? GridChecker : ((round % 3 == 1) ? GridBlocks : GridSparse));
        ray_mode  = (round % 2 == 0) ? 1 : 0;
        code_mode = round % 3;
        set_dt((ray_mode != 0) ? FIX_W'($urandom_range(64, 8192)) : pick_dt());
        fixed_len   = (round == 3) ? 1 : 0;
        cfg.contact = 4'($urandom_range(0, 9));
        start_phase($urandom_range(30, 60), $urandom_range(1, 64), $urandom_range(30, 100),
                    $urandom_range(20, 100), $urandom_range(20, 100));
        finish_phase(
            $sformatf(
            "proposal P %0d, round %0d, codes %0d, contact %0d", p, round, code_mode, cfg.contact));
      end
      fixed_len = 0;
      occupancy_load(GridOneFine);
      ray_mode  = 2;
      code_mode = 1;
      set_dt(FIX_W'($urandom_range(256, 2048)));
      cfg.contact = 4'($urandom_range(0, 8));
      start_phase(40, 32, 100, 100, 100);
      finish_phase($sformatf("proposal P %0d, one fine cell", p));
    end
    set_proposal(1'b0, 0);

    // lane counters on the same kind of scene without and with proposals
    occupancy_load(GridBlocks);
    ray_mode = 1;
    cfg.contact = '0;
    set_dt(FIX_W'(12'h400));
    stop_percent = 0;
    process::self().srandom(lane_seed);
    lane_reseed = 1'b1;
    @(negedge clk);
    replay_on = 1'b1;
    for (int run = 0; run < 3; run++) begin
      longint start_cycle;
      longint points;
      longint samples;
      set_proposal(run != 0, 2);
      code_mode = (run == 1) ? 0 : 1;
      full_len = 1'b1;
      replay_next = 0;
      start_phase(60, 64, 100, 100, 100);
      start_cycle = cycle;
      finish_phase($sformatf("lane counters, run %0d", run));
      points  = 0;
      samples = 0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        points += phase_points[lane];
        samples += phase_samples[lane];
      end
      $display(
          "lane counters %s: %0d cycles, %0d lane cycles issuing, %0d grid points issued, %0d samples",
          (run == 0) ? "without proposals" : ((run == 1) ? "with proposals, P 2, every code 3" : "with proposals, P 2, random codes"),
          cycle - start_cycle, phase_issue_cycles, points, samples);
      full_len = 1'b0;
    end
    replay_on = 1'b0;
    set_proposal(1'b0, 0);

    for (int p = 0; p < 4; p++) begin
      for (int code = 1; code <= p + 1; code++) begin
        for (int i = 0; i < (1 << (code - 1)); i++) begin
          corner_check($sformatf("main segment cut after point %0d of code %0d at P %0d", i, code, p
                       ), longint'(cut_seen[p][code][i]));
        end
      end
    end
    corner_check("proposal segment resumed at the next interval", prop_ends_full_next);
    corner_check("main segment with no sample", main_ends_empty);
    corner_check("main segment closed by contact", main_ends_contact_cut);
    corner_check("proposal segment with every code zero", main_skipped);
    corner_check("ray stopped after a main pass", rays_stopped);
    corner_check("delta saturated", delta_saturated);
    $display("proposal samples %0d, main samples %0d", prop_samples, main_samples);
    corner_check("segment with no sample", ends_empty);
    corner_check("full segment", ends_full);
    corner_check("next t clamped", ends_clamped);
    corner_check("position clamped low", pos_low);
    corner_check("position clamped high", pos_high);
    corner_check("sample port stalled", stalls_seen);
    corner_check("segment closed by contact", contact_cut);
    corner_check("segment with a contact sample", contact_ends);
    corner_check("segment of one sample", len_one);
    corner_check("empty cell skipped", skips_seen);
    corner_check("empty block skipped", block_skips);
    corner_check("slot killed in mid-segment", kills_cut);
    corner_check("sample on a coarse face after a skip", face_samples);
    for (int index = 0; index < 8; index++) begin
      corner_check($sformatf("sample in the fine cell at corner %0d", index),
                   corner_samples[index]);
    end
    corner_check("both walkers of a lane retiring", both_retire);
    corner_check("both walkers of a lane holding a sample", both_shown);
    corner_check("request taken while one walker is full", one_walker_full);
    $display("rays %0d, samples %0d, segment ends %0d (%0d ended, %0d empty, %0d clamped)",
             rays_started, samples_checked, ends_checked, ends_ended, ends_empty, ends_clamped);
    $display("grid points examined by the lanes %0d", total_points);
    if (errors == 0) begin
      $display("marcher: 1 passed, 0 failed");
    end else begin
      $display("marcher: 0 passed, 1 failed (%0d errors)", errors);
    end
    $finish;
  end

endmodule
