`timescale 1ns / 1ps

module tb_compositor;
  import ftb_pkg::*;

  localparam int TbSlots = 64;
  localparam int Watchdog = 4000;
  localparam logic [FIX_W-1:0] ThreshReset = 24'h000347;

  typedef struct {
    logic [15:0] sigma;
    logic [15:0] rgb[3];
    logic [23:0] t;
    logic [23:0] delta;
  } smp_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  frame_cfg_t              cfg;
  logic                    pick_valid;
  logic                    pick_ready;
  pick_t                   pick;
  logic                    rb_rd_valid;
  tag_t                    rb_rd_tag;
  rb_entry_t               rb_rd_entry;
  logic                    acc_rd_valid;
  logic       [SLOT_W-1:0] acc_rd_slot;
  acc_t                    acc_rd_data;
  logic                    acc_wr_valid;
  acc_wr_t                 acc_wr;
  logic                    handback_valid;
  handback_t               handback;
  logic                    perf_composited;

  ftb_compositor u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cfg_i            (cfg),
      .pick_valid_i     (pick_valid),
      .pick_ready_o     (pick_ready),
      .pick_i           (pick),
      .rb_rd_valid_o    (rb_rd_valid),
      .rb_rd_tag_o      (rb_rd_tag),
      .rb_rd_entry_i    (rb_rd_entry),
      .acc_rd_valid_o   (acc_rd_valid),
      .acc_rd_slot_o    (acc_rd_slot),
      .acc_rd_data_i    (acc_rd_data),
      .acc_wr_valid_o   (acc_wr_valid),
      .acc_wr_o         (acc_wr),
      .handback_valid_o (handback_valid),
      .handback_o       (handback),
      .perf_composited_o(perf_composited)
  );

  // reference compositing from the interface specification
  longint exp2_table[65];

  function automatic longint color_ref(logic [15:0] h);
    int  e;
    real v;
    e = h[14:10];
    if (e == 31 && h[9:0] != 0) return 0;
    if (e == 0) v = 0.0;
    else v = (1.0 + h[9:0] / 1024.0) * (2.0 ** (e - 15));
    if (h[15]) v = -v;
    if (v < 0.0) v = 0.0;
    if (v > 1.0) v = 1.0;
    return longint'($floor(v * 8388608.0));
  endfunction

  function automatic longint x_ref(logic [15:0] sigma, longint delta);
    longint m, q, x;
    int e, s;
    e = sigma[14:10];
    m = 1024 + sigma[9:0];
    q = m * delta * 94548;
    s = (e - 25) - 19;
    x = (s >= 0) ? (q <<< s) : (q >>> -s);
    if (x > 4194303) x = 4194303;
    return x;
  endfunction

  function automatic bit opaque_ref(logic [15:0] sigma);
    return sigma == 16'h7C00;
  endfunction

  function automatic bit zero_ref(logic [15:0] sigma);
    return sigma[15] || sigma[14:10] == 0 || (sigma[14:10] == 31 && sigma[9:0] != 0);
  endfunction

  function automatic longint atten_ref(longint x);
    longint k, r, g;
    k = (x >>> 10) & 63;
    r = x & 'h3FF;
    g = exp2_table[k] - (((exp2_table[k] - exp2_table[k+1]) * r) >>> 10);
    return g >>> (x >>> 16);
  endfunction

  bit seg_seen  [64];
  bit shift_seen[64];
  int floored = 0;
  int floor_below = 0;
  int floor_at = 0;
  int fronts_opaque = 0;
  int fronts_later_segment = 0;
  int fronts_later_sample = 0;

  int codes_seen[4][5];
  int codes_after_stop = 0;
  int prop_fronts = 0;
  int prop_trans_low = 0;
  int prop_partial = 0;

  // the front is set by proposal samples with proposals on and WMIN above zero, by main
  // samples otherwise
  function automatic bit front_of_proposals();
    return cfg.proposal && cfg.wmin != 0;
  endfunction

  // attenuation of one sample; x below the frame's alpha floor gives alpha zero
  function automatic longint atten_of(smp_t s);
    longint a, x;
    if (opaque_ref(s.sigma)) a = 0;
    else if (zero_ref(s.sigma)) a = 1 << 23;
    else begin
      x = x_ref(s.sigma, s.delta);
      seg_seen[(x>>10)&63] = 1'b1;
      shift_seen[x>>16] = 1'b1;
      a = atten_ref(x);
      if (x < longint'(cfg.alpha_floor)) begin
        a = 1 << 23;
        floored++;
      end
      if (cfg.alpha_floor != 0 && x == longint'(cfg.alpha_floor) - 1) floor_below++;
      if (cfg.alpha_floor != 0 && x == longint'(cfg.alpha_floor)) floor_at++;
    end
    return a;
  endfunction

  // one composited main sample; the first sample of nonzero alpha records the front, bits 23:10
  // of its t
  task automatic ref_step(inout longint tr, inout longint col[3], inout longint dep,
                          inout bit found, inout int front, input smp_t s, input int segment,
                          input int index);
    longint a, alpha, w;
    a = atten_of(s);
    alpha = (1 << 23) - a;
    if (alpha != 0 && !found && !front_of_proposals()) begin
      found = 1'b1;
      front = int'(s.t >> 10);
      if (opaque_ref(s.sigma)) fronts_opaque++;
      if (segment > 0) fronts_later_segment++;
      if (segment == 0 && index > 0) fronts_later_sample++;
    end
    w = (tr * alpha) >>> 23;
    tr = (tr * a) >>> 23;
    for (int ch = 0; ch < 3; ch++) col[ch] = col[ch] + ((w * color_ref(s.rgb[ch])) >>> 23);
    dep = dep + ((w * longint'(s.t)) >>> 23);
  endtask

  // one composited proposal sample: its weight against W = WMIN << 7 gives the count code,
  // then T_P takes the attenuation
  task automatic ref_prop_step(inout longint trp, output int code, inout bit found,
                               inout int front, input smp_t s);
    longint a, alpha, w, bound;
    a = atten_of(s);
    alpha = (1 << 23) - a;
    if (alpha != 0 && !found && front_of_proposals()) begin
      found = 1'b1;
      front = int'(s.t >> 10);
      prop_fronts++;
    end
    bound = longint'(cfg.wmin) << 7;
    if (trp < bound) prop_trans_low++;
    w = (trp * alpha) >>> 23;
    code = 0;
    for (int m = 0; m <= int'(cfg.prop_p); m++) begin
      if (w >= (bound << m)) code = m + 1;
    end
    if (trp < bound && code != 0) codes_after_stop++;
    codes_seen[cfg.prop_p][code]++;
    trp = (trp * a) >>> 23;
  endtask

  // stimulus state
  smp_t      smp                  [TbSlots] [8];
  bit        ent_valid            [TbSlots] [8];
  longint    arrive               [TbSlots] [8];
  int        seg_n                [TbSlots];
  int        seg_next             [TbSlots];
  int        segs_left            [TbSlots];
  bit        active               [TbSlots];
  bit        held                 [TbSlots];
  bit        queued               [TbSlots];
  int        read_next            [TbSlots];
  int        read_good            [TbSlots];
  bit        read_stop            [TbSlots];
  int        pick_idx             [TbSlots];
  longint    ref_tr               [TbSlots];
  longint    ref_col              [TbSlots] [3];
  longint    ref_dep              [TbSlots];
  bit        ref_found            [TbSlots];
  int        ref_front            [TbSlots];
  int        rays_front = 0;
  int        rays_no_front = 0;
  acc_t      acc_mem              [TbSlots];
  bit        seg_prop             [TbSlots];
  longint    ref_trp              [TbSlots];
  int        ref_codes            [TbSlots] [8];
  int        ready_q              [      $];

  acc_t      acc_s1;
  rb_entry_t rb_s1;
  longint    cycle = 0;
  longint    last_progress = 0;
  int        errors = 0;
  localparam int CycleLimit = 2_000_000;
  localparam int MaxErrors = 20;
  int        composited_total = 0;
  int        exp_comp;
  bit        exp_term;
  int        segs_done            [TbSlots];
  int        first_sigma = 0;
  int        term_first = 0;
  int        term_middle = 0;
  int        term_last = 0;
  int        term_single = 0;
  int        term_opaque_first = 0;
  int        term_zero = 0;
  int        terminated_total = 0;
  int        perf_total = 0;
  int        samples_total = 0;
  int        rays_left = 0;
  int        rays_to_start = 0;
  int        phase = 0;
  int        sweep_pos = 0;
  int        sweep_len = 0;
  longint    sweep_x              [      $];
  bit        prearrive = 1'b0;
  longint    end_cycle = 0;

  // the testbench's slots are spread over the whole slot range, so that the written slot's
  // one-hot groups are set in every bit and every lane
  int slot_index[NUM_SLOTS];
  bit handback_high_seen[HB_HIGH_N];
  bit handback_low_seen[HB_LOW_N];
  bit write_high_seen[NUM_LANES][WR_HIGH_N];
  bit write_low_seen[NUM_LANES][WR_LOW_N];

  function automatic int slot_of(int index);
    int lane;
    int high;
    lane = index % 4;
    high = index / 4;
    return 64 * high + 4 * ((high + 5 * lane) % 16) + lane;
  endfunction

  function automatic int index_of(logic [SLOT_W-1:0] slot);
    return slot_index[slot];
  endfunction

  // one-hot groups of a written slot as the interface gives them, all zero without a write
  task automatic check_groups(bit written, int slot);
    logic [HB_HIGH_N-1:0] handback_high;
    logic [HB_LOW_N-1:0] handback_low;
    logic [NUM_LANES-1:0][WR_HIGH_N-1:0] write_high;
    logic [NUM_LANES-1:0][WR_LOW_N-1:0] write_low;
    int lane;
    int index;
    handback_high = '0;
    handback_low = '0;
    write_high = '0;
    write_low = '0;
    if (written) begin
      lane  = slot % NUM_LANES;
      index = slot / NUM_LANES;
      handback_high[slot/HB_LOW_N] = 1'b1;
      handback_low[slot%HB_LOW_N] = 1'b1;
      write_high[lane][index/WR_LOW_N] = 1'b1;
      write_low[lane][index%WR_LOW_N] = 1'b1;
      handback_high_seen[slot/HB_LOW_N] = 1'b1;
      handback_low_seen[slot%HB_LOW_N] = 1'b1;
      write_high_seen[lane][index/WR_LOW_N] = 1'b1;
      write_low_seen[lane][index%WR_LOW_N] = 1'b1;
    end
    if (handback.hot_high !== handback_high || handback.hot_low !== handback_low) begin
      $error("hand-back groups %h %h, expected %h %h (written %b, slot %0d)", handback.hot_high,
             handback.hot_low, handback_high, handback_low, written, slot);
      errors++;
    end
    if (acc_wr.hot_high !== write_high || acc_wr.hot_low !== write_low) begin
      $error("accumulator write groups %h %h, expected %h %h (written %b, slot %0d)",
             acc_wr.hot_high, acc_wr.hot_low, write_high, write_low, written, slot);
      errors++;
    end
  endtask

  function automatic logic [15:0] rand_sigma();
    logic [15:0] specials[14] = '{
        16'h7C00,
        16'hFC00,
        16'h7E00,
        16'h7C01,
        16'hFE00,
        16'h8000,
        16'h0000,
        16'h0001,
        16'h03FF,
        16'h8400,
        16'h7BFF,
        16'h0400,
        16'h7800,
        16'hFBFF
    };
    case ($urandom % 8)
      0: return specials[$urandom%14];
      1: return 16'($urandom);
      default: return {1'b0, 5'(10 + $urandom % 16), 10'($urandom)};
    endcase
  endfunction

  function automatic logic [15:0] rand_color();
    logic [15:0] specials[16] = '{
        16'h7C00,
        16'hFC00,
        16'h7E00,
        16'h7C01,
        16'hFE00,
        16'h8000,
        16'h0000,
        16'h0001,
        16'h03FF,
        16'h8400,
        16'h7BFF,
        16'h0400,
        16'h3C00,
        16'h3BFF,
        16'h3C01,
        16'h4000
    };
    case ($urandom % 6)
      0: return specials[$urandom%16];
      1: return 16'($urandom);
      default: return {1'b0, 5'(1 + $urandom % 15), 10'($urandom)};
    endcase
  endfunction

  function automatic logic [23:0] rand_delta();
    case ($urandom % 6)
      0: return 24'h000800;
      1: return 24'($urandom);
      2: return (($urandom % 2) != 0) ? 24'hFFFFFF : 24'h000000;
      default: return 24'($urandom % 'h4000);
    endcase
  endfunction

  // a sample whose Q6.16 exponent argument lands on x0
  function automatic smp_t sweep_sample(longint x0);
    smp_t   s;
    longint m;
    s.sigma = {1'b0, 5'd20, 10'($urandom)};
    m = 1024 + s.sigma[9:0];
    s.delta = 24'((x0 << 24) / (m * 94548));
    for (int ch = 0; ch < 3; ch++) s.rgb[ch] = rand_color();
    s.t = 24'($urandom);
    return s;
  endfunction

  // a sample whose x is exactly x0: at exponent 16 one step of delta moves x by less than one
  function automatic smp_t floor_sample(longint x0);
    smp_t   s;
    longint m;
    longint d;
    if (x0 < 0) x0 = 0;
    s.sigma = {1'b0, 5'd16, 10'($urandom)};
    m = 1024 + s.sigma[9:0];
    d = ((x0 << 28) + m * 94548 - 1) / (m * 94548);
    s.delta = (d > 'hFFFFFF) ? 24'hFFFFFF : 24'(d);
    for (int ch = 0; ch < 3; ch++) s.rgb[ch] = rand_color();
    s.t = 24'($urandom);
    return s;
  endfunction

  // samples at the floor, below it, above it and at random
  function automatic smp_t floor_mix();
    smp_t   s;
    longint f;
    f = longint'(cfg.alpha_floor);
    case ($urandom % 4)
      0: s = floor_sample(f - 1 + $urandom % 3);
      1: s = floor_sample(longint'($urandom) % (f + 1));
      2: s = floor_sample(f + $urandom % 'h10000);
      default: begin
        s.sigma = rand_sigma();
        for (int ch = 0; ch < 3; ch++) s.rgb[ch] = rand_color();
        s.t = 24'($urandom);
        s.delta = rand_delta();
      end
    endcase
    return s;
  endfunction

  task automatic new_segment(int slot);
    int n;
    n = (phase == 0) ? 1 : (phase == 2 || phase == 4) ? 8 : 1 + $urandom % 8;
    seg_n[slot] = n;
    seg_next[slot] = 0;
    // a proposal segment comes first, then either pass, since the order is the ray table's
    seg_prop[slot] = cfg.proposal && (segs_done[slot] == 0 || $urandom % 2 == 0);
    if (seg_prop[slot]) begin
      for (int i = 0; i < 8; i++) ref_codes[slot][i] = 0;
    end
    for (int i = 0; i < 8; i++) begin
      ent_valid[slot][i] = 1'b0;
      arrive[slot][i] = -1;
    end
    for (int i = 0; i < n; i++) begin
      if (phase == 0) begin
        smp[slot][i] = sweep_sample(sweep_x[sweep_pos]);
        sweep_pos++;
      end else if (phase == 5) begin
        smp[slot][i] = floor_mix();
      end else begin
        smp[slot][i].sigma = rand_sigma();
        for (int ch = 0; ch < 3; ch++) smp[slot][i].rgb[ch] = rand_color();
        smp[slot][i].t = 24'($urandom);
        smp[slot][i].delta = rand_delta();
      end
      arrive[slot][i] = prearrive ? cycle + 1 : cycle + 1 + $urandom % 40;
      samples_total++;
    end
  endtask

  task automatic new_ray(int slot);
    rays_to_start--;
    active[slot] = 1'b1;
    segs_left[slot] = (phase == 0) ? 1 : 1 + $urandom % 4;
    if (phase == 4) segs_left[slot] = 2;
    ref_tr[slot] = 1 << 23;
    ref_dep[slot] = 0;
    ref_found[slot] = 1'b0;
    ref_front[slot] = 0;
    for (int ch = 0; ch < 3; ch++) ref_col[slot][ch] = 0;
    acc_mem[slot].trans = ONE_Q1_23;
    acc_mem[slot].color = '0;
    acc_mem[slot].depth = '0;
    acc_mem[slot].front_found = 1'b0;
    acc_mem[slot].front = '0;
    acc_mem[slot].proposal = 1'b0;
    acc_mem[slot].trans_p = ONE_Q1_23;
    acc_mem[slot].counts = '0;
    ref_trp[slot] = 1 << 23;
    for (int i = 0; i < 8; i++) ref_codes[slot][i] = 0;
    segs_done[slot] = 0;
    new_segment(slot);
    // first sample of the ray from a chosen sigma
    if (first_sigma == 1) smp[slot][0].sigma = 16'h7C00;
    else if (first_sigma == 2) smp[slot][0].sigma = ($urandom % 2 != 0) ? 16'h7E00 : 16'hFC01;
    else if (first_sigma == 3) smp[slot][0].sigma = ($urandom % 2 != 0) ? 16'h7C00 : 16'h7E00;
  endtask

  task automatic end_ray(int slot);
    active[slot] = 1'b0;
    if (ref_found[slot]) rays_front++;
    else rays_no_front++;
    rays_left--;
    if (rays_to_start > 0 && !(phase == 0 && sweep_pos >= sweep_len)) begin
      new_ray(slot);
    end
  endtask

  task automatic end_segment(int slot);
    segs_left[slot]--;
    segs_done[slot]++;
    if (segs_left[slot] > 0) new_segment(slot);
    else end_ray(slot);
  endtask

  // behavioral tag manager and ray table
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;

      if (perf_composited) perf_total++;

      // hand-back with accumulators
      if (handback_valid !== acc_wr_valid) begin
        $error("hand-back and accumulator write not in one cycle");
        errors++;
      end
      if (!handback_valid && !acc_wr_valid) check_groups(1'b0, 0);
      if (handback_valid) begin
        int slot;
        slot = index_of(handback.slot);
        last_progress = cycle;
        if (handback.terminate === 1'b1) terminated_total++;
        if (slot < 0 || !held[slot]) begin
          $error("hand-back of slot %0d not held", handback.slot);
          errors++;
        end else begin
          check_groups(1'b1, slot_of(slot));
          if (acc_wr.slot != handback.slot) begin
            $error("accumulator write slot %0d, hand-back slot %0d", acc_wr.slot, handback.slot);
            errors++;
          end
          // reference: composite the samples read valid, stopping at the first one after
          // which T is below the threshold
          exp_comp = 0;
          exp_term = 1'b0;
          if (seg_prop[slot]) begin
            // a proposal segment composites every sample read valid and never terminates
            for (int i = seg_next[slot]; i < pick_idx[slot] + read_good[slot] && i < seg_n[slot]; i++) begin
              ref_prop_step(ref_trp[slot], ref_codes[slot][i], ref_found[slot], ref_front[slot],
                            smp[slot][i]);
              exp_comp++;
            end
          end
          for (int i = seg_next[slot]; !seg_prop[slot] && i < pick_idx[slot] + read_good[slot] && i < seg_n[slot]; i++) begin
            ref_step(ref_tr[slot], ref_col[slot], ref_dep[slot], ref_found[slot], ref_front[slot],
                     smp[slot][i], segs_done[slot], i);
            exp_comp++;
            if (ref_tr[slot] < longint'(cfg.t_thresh)) begin
              exp_term = 1'b1;
              if (seg_n[slot] == 1) term_single++;
              else if (i == 0) term_first++;
              else if (i == seg_n[slot] - 1) term_last++;
              else term_middle++;
              if (i == 0 && segs_done[slot] == 0 && opaque_ref(smp[slot][i].sigma)) term_opaque_first++;
              if (zero_ref(smp[slot][i].sigma)) term_zero++;
              break;
            end
          end
          if (handback.terminate !== exp_term || acc_wr.terminate !== exp_term) begin
            $error("slot %0d terminate %b, write %b, expected %b", slot, handback.terminate,
                   acc_wr.terminate, exp_term);
            errors++;
          end
          if (exp_term) begin
            if (handback.composited != exp_comp || handback.next_idx != seg_next[slot] + exp_comp) begin
              $error("slot %0d terminating hand-back next %0d composited %0d, expected %0d", slot,
                     handback.next_idx, handback.composited, exp_comp);
              errors++;
            end
          end else if (handback.composited != read_good[slot]
              || handback.next_idx != pick_idx[slot] + read_good[slot]
              || !(read_stop[slot] || handback.next_idx == 8)) begin
            $error("slot %0d hand-back next %0d composited %0d, expected %0d and %0d", slot,
                   handback.next_idx, handback.composited, pick_idx[slot] + read_good[slot],
                   read_good[slot]);
            errors++;
          end
          composited_total += handback.composited;
          if (acc_wr.acc.trans != ref_tr[slot] || acc_wr.acc.depth != ref_dep[slot]
              || acc_wr.acc.color[0] != ref_col[slot][0]
              || acc_wr.acc.color[1] != ref_col[slot][1]
              || acc_wr.acc.color[2] != ref_col[slot][2]) begin
            $error("slot %0d accumulators T %h C %h %h %h D %h, reference T %h C %h %h %h D %h",
                   slot, acc_wr.acc.trans, acc_wr.acc.color[0], acc_wr.acc.color[1],
                   acc_wr.acc.color[2], acc_wr.acc.depth, ref_tr[slot], ref_col[slot][0],
                   ref_col[slot][1], ref_col[slot][2], ref_dep[slot]);
            errors++;
          end
          if (acc_wr.acc.front_found !== ref_found[slot]
              || (ref_found[slot] && int'(acc_wr.acc.front) != ref_front[slot])) begin
            $error("slot %0d front found %b at %h, reference found %b at %h", slot,
                   acc_wr.acc.front_found, acc_wr.acc.front, ref_found[slot], ref_front[slot]);
            errors++;
          end
          if (acc_wr.acc.trans_p != ref_trp[slot]) begin
            $error("slot %0d T_P %h, reference %h", slot, acc_wr.acc.trans_p, ref_trp[slot]);
            errors++;
          end
          for (int i = 0; i < 8; i++) begin
            if (int'(acc_wr.acc.counts[i]) != ref_codes[slot][i]) begin
              $error("slot %0d code %0d is %0d, reference %0d (proposal %b)", slot, i,
                     acc_wr.acc.counts[i], ref_codes[slot][i], seg_prop[slot]);
              errors++;
            end
          end
          if (seg_prop[slot] && pick_idx[slot] > 0) prop_partial++;
          held[slot] = 1'b0;
          seg_next[slot] = handback.next_idx;
          acc_mem[slot] = acc_wr.acc;
          if (exp_term) end_ray(slot);
          else if (seg_next[slot] == seg_n[slot]) end_segment(slot);
        end
      end

      // accumulator read, forwarding a write of the same cycle
      begin
        acc_t read_acc;
        int   read_slot;
        read_slot = index_of(acc_rd_slot);
        read_acc = (acc_wr_valid && acc_wr.slot == acc_rd_slot) ? acc_wr.acc
            : acc_mem[(read_slot < 0) ? 0 : read_slot];
        read_acc.proposal = seg_prop[(read_slot < 0) ? 0 : read_slot];
        acc_s1 <= read_acc;
        if (acc_rd_valid && (read_slot < 0 || !held[read_slot])) begin
          $error("accumulator read of slot %0d not held", acc_rd_slot);
          errors++;
        end
      end
      acc_rd_data <= acc_s1;

      // entry read as it stands before this cycle's arrivals
      if (rb_rd_valid) begin
        int slot;
        int idx;
        rb_entry_t e;
        slot = index_of(rb_rd_tag.slot);
        idx  = rb_rd_tag.idx;
        if (slot < 0 || !held[slot] || read_stop[slot] || idx != read_next[slot]) begin
          $error("entry read %0d.%0d out of order", rb_rd_tag.slot, idx);
          errors++;
        end else begin
          e.valid = ent_valid[slot][idx];
          e.head = seg_prop[slot];
          e.next_valid = idx + 1 < 8 && ent_valid[slot][idx+1];
          e.result.sigma = smp[slot][idx].sigma;
          e.result.red = smp[slot][idx].rgb[0];
          e.result.green = smp[slot][idx].rgb[1];
          e.result.blue = smp[slot][idx].rgb[2];
          e.t = smp[slot][idx].t;
          e.delta = smp[slot][idx].delta;
          read_next[slot]++;
          if (e.valid) read_good[slot]++;
          if (!e.valid || !e.next_valid) read_stop[slot] = 1'b1;
          rb_s1 <= e;
        end
      end
      rb_rd_entry <= rb_s1;

      // arrivals
      for (int s = 0; s < TbSlots; s++) begin
        for (int i = 0; i < 8; i++) begin
          if (active[s] && arrive[s][i] == cycle) ent_valid[s][i] = 1'b1;
        end
      end

      // pick handshake
      if (pick_valid && pick_ready) begin
        int slot;
        slot = ready_q.pop_front();
        queued[slot] = 1'b0;
        held[slot] = 1'b1;
        pick_idx[slot] = pick.idx;
        read_next[slot] = pick.idx;
        read_good[slot] = 0;
        read_stop[slot] = 1'b0;
      end

      // wake-up
      for (int s = 0; s < TbSlots; s++) begin
        if (active[s] && !held[s] && !queued[s] && seg_next[s] < 8 && ent_valid[s][seg_next[s]]) begin
          queued[s] = 1'b1;
          ready_q.push_back(s);
        end
      end

      if (ready_q.size() > 0 && ($urandom % 8 != 0 || prearrive)) begin
        pick_valid <= 1'b1;
        pick.slot  <= SLOT_W'(slot_of(ready_q[0]));
        pick.idx   <= CNT_W'(seg_next[ready_q[0]]);
      end else if (!(pick_valid && !pick_ready)) begin
        pick_valid <= 1'b0;
      end

      if (cycle - last_progress > Watchdog) begin
        $error("watchdog: no hand-back for %0d cycles", Watchdog);
        $finish;
      end

      // a hand-back stream that never completes the sweep would run forever
      if (cycle > CycleLimit) begin
        $error("cycle limit of %0d reached", CycleLimit);
        $finish;
      end
      if (errors > MaxErrors) begin
        $error("stopping after %0d errors", errors);
        $finish;
      end
    end
  end

  task automatic run_phase(int p, int rays, bit pre);
    longint start;
    int done_before;
    phase = p;
    prearrive = pre;
    rays_left = rays;
    rays_to_start = rays;
    start = cycle;
    done_before = composited_total;
    for (int s = 0; s < TbSlots && s < rays; s++) new_ray(s);
    last_progress = cycle;
    @(posedge clk);
    while (busy()) @(posedge clk);
    end_cycle = cycle;
    repeat (40) @(posedge clk);
    $display("phase %0d: %0d samples composited in %0d cycles", p, composited_total - done_before,
             cycle - start);
  endtask

  function automatic bit busy();
    for (int s = 0; s < TbSlots; s++) if (active[s]) return 1'b1;
    return 1'b0;
  endfunction

  initial begin
    int seed;
    int samples_seed;
    int terminated_seed;
    int rays_seed;
    longint start;
    real rate;
    logic [FLOOR_W-1:0] floor_values[5];
    for (int k = 0; k <= 64; k++)
    exp2_table[k] = longint'($floor((2.0 ** 23) * (2.0 ** (-k / 64.0)) + 0.5));
    if (exp2_table[1] != 8298246 || exp2_table[63] != 4239977 || exp2_table[64] != 4194304) begin
      $error("exp2 reference table");
      errors++;
    end
    cfg = '0;
    cfg.t_thresh = ThreshReset;
    pick_valid = 1'b0;
    pick = '0;
    rb_rd_entry = '0;
    acc_rd_data = '0;
    for (int s = 0; s < TbSlots; s++) begin
      active[s] = 0;
      held[s]   = 0;
      queued[s] = 0;
    end
    foreach (slot_index[s]) slot_index[s] = -1;
    for (int s = 0; s < TbSlots; s++) begin
      if (slot_of(s) >= NUM_SLOTS || slot_index[slot_of(s)] >= 0) begin
        $error("slot %0d placed twice or out of range", slot_of(s));
        errors++;
      end else begin
        slot_index[slot_of(s)] = s;
      end
    end

    // every exp2 segment at every integer shift, then a dense sweep
    for (int sh = 0; sh < 64; sh++)
    for (int k = 0; k < 64; k++)
    sweep_x.push_back((longint'(sh) << 16) | (k << 10) | ($urandom % 1024));
    for (longint x = 0; x < 4194304; x += 263) sweep_x.push_back(x);
    sweep_len = sweep_x.size();

    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    run_phase(0, 1 << 30, 1'b0);
    for (int i = 0; i < 64; i++) begin
      if (!seg_seen[i] || !shift_seen[i]) begin
        $error("exp2 segment or shift %0d not reached", i);
        errors++;
      end
    end

    // random samples at the reset threshold, terminating anywhere in a segment
    run_phase(1, 3000, 1'b0);
    $display("terminations: first %0d, middle %0d, last %0d, one-sample segment %0d",
             term_first, term_middle, term_last, term_single);
    if (term_first == 0 || term_middle == 0 || term_last == 0) begin
      $error("termination on the first, a middle and the last sample not all reached");
      errors++;
    end

    // rate with every entry present at pick; a zero threshold never terminates
    cfg.t_thresh = '0;
    start = cycle;
    seed = composited_total;
    samples_seed = samples_total;
    terminated_seed = terminated_total;
    run_phase(2, 2000, 1'b1);
    rate = real'(composited_total - seed) / real'(end_cycle - start);
    if (terminated_total != terminated_seed || composited_total - seed != samples_total - samples_seed) begin
      $error("zero threshold: %0d terminations, %0d of %0d samples composited",
             terminated_total - terminated_seed, composited_total - seed, samples_total - samples_seed);
      errors++;
    end
    $display("rate with entries present %0.3f a cycle", rate);
    if (rate < 0.95) begin
      $error("compositing rate %0.3f below 0.95 a cycle", rate);
      errors++;
    end

    // a threshold above one terminates every ray at its first sample, nan sigma included
    cfg.t_thresh = 24'h800001;
    first_sigma = 3;
    seed = composited_total;
    terminated_seed = terminated_total;
    rays_seed = term_zero;
    run_phase(3, 500, 1'b0);
    if (terminated_total - terminated_seed != 500 || composited_total - seed != 500 || term_zero == rays_seed) begin
      $error("threshold above one: %0d rays terminated, %0d samples composited, of 500",
             terminated_total - terminated_seed, composited_total - seed);
      errors++;
    end

    // infinite sigma first terminates at once, nan sigma first carries no density
    cfg.t_thresh = ThreshReset;
    first_sigma = 1;
    rays_seed = term_opaque_first;
    terminated_seed = terminated_total;
    run_phase(4, 300, 1'b0);
    if (term_opaque_first - rays_seed != 300 || terminated_total - terminated_seed != 300) begin
      $error("infinite sigma first: %0d of 300 rays terminated at the first sample",
             term_opaque_first - rays_seed);
      errors++;
    end
    first_sigma = 2;
    seed = composited_total;
    samples_seed = samples_total;
    run_phase(4, 300, 1'b0);
    $display("nan sigma first: %0d of %0d samples composited", composited_total - seed,
             samples_total - samples_seed);
    first_sigma = 0;

    // alpha floors from one step to the largest x, fronts across hand-backs
    if (floored != 0) begin
      $error("%0d samples floored at a floor of zero", floored);
      errors++;
    end
    floor_values = '{22'h000001, 22'h000400, 22'($urandom), 22'h3FFFFE, 22'h3FFFFF};
    foreach (floor_values[f]) begin
      cfg.alpha_floor = floor_values[f];
      run_phase(5, 400, 1'b0);
    end
    cfg.alpha_floor = '0;
    $display("floor: %0d samples cleared, %0d one below, %0d at the floor", floored, floor_below,
             floor_at);
    $display("fronts: %0d rays with, %0d without, %0d opaque, %0d after a hand-back of a segment, %0d later in the first",
             rays_front, rays_no_front, fronts_opaque, fronts_later_segment, fronts_later_sample);
    if (floored == 0 || floor_below == 0 || floor_at == 0) begin
      $error("samples below and at the floor not all reached");
      errors++;
    end
    if (rays_front == 0 || rays_no_front == 0 || fronts_opaque == 0 || fronts_later_segment == 0
        || fronts_later_sample == 0) begin
      $error("front cases not all reached");
      errors++;
    end

    // proposal and main segments at every P, with WMIN zero, in the middle and at its largest
    begin
      logic [WMIN_W-1:0] wmin_values[3];
      wmin_values = '{16'h0000, 16'h0400 + 16'($urandom % 'h400), 16'hFFFF};
      cfg.proposal = 1'b1;
      for (int p = 0; p <= PROP_P_MAX; p++) begin
        foreach (wmin_values[v]) begin
          cfg.prop_p = PROP_P_W'(p);
          cfg.wmin = wmin_values[v];
          run_phase(6, 200, 1'b0);
        end
      end
      cfg.proposal = 1'b0;
      cfg.prop_p = '0;
      cfg.wmin = '0;
    end
    for (int p = 0; p <= PROP_P_MAX; p++) begin
      $display("codes at P = %0d: %0d %0d %0d %0d %0d", p, codes_seen[p][0], codes_seen[p][1],
               codes_seen[p][2], codes_seen[p][3], codes_seen[p][4]);
      for (int c = 0; c <= p + 1; c++) begin
        if (codes_seen[p][c] == 0) begin
          $error("code %0d not reached at P = %0d", c, p);
          errors++;
        end
      end
      for (int c = p + 2; c <= 4; c++) begin
        if (codes_seen[p][c] != 0) begin
          $error("code %0d above P + 1 at P = %0d", c, p);
          errors++;
        end
      end
    end
    $display("proposal: %0d samples with T_P below W, %0d fronts, %0d later pick-ups of a segment",
             prop_trans_low, prop_fronts, prop_partial);
    if (codes_after_stop != 0) begin
      $error("%0d codes above zero after T_P fell below W", codes_after_stop);
      errors++;
    end
    if (prop_trans_low == 0 || prop_fronts == 0 || prop_partial == 0) begin
      $error("proposal cases not all reached");
      errors++;
    end

    // every bit of every group set by some write
    foreach (handback_high_seen[j]) begin
      if (!handback_high_seen[j]) begin
        $error("bit %0d of the hand-back's high group never set", j);
        errors++;
      end
    end
    foreach (handback_low_seen[j]) begin
      if (!handback_low_seen[j]) begin
        $error("bit %0d of the hand-back's low group never set", j);
        errors++;
      end
    end
    foreach (write_high_seen[k, j]) begin
      if (!write_high_seen[k][j]) begin
        $error("bit %0d of lane %0d's high group never set", j, k);
        errors++;
      end
    end
    foreach (write_low_seen[k, j]) begin
      if (!write_low_seen[k][j]) begin
        $error("bit %0d of lane %0d's low group never set", j, k);
        errors++;
      end
    end

    if (busy()) begin
      $error("rays left unfinished");
      errors++;
    end
    if (perf_total != composited_total) begin
      $error("composited %0d, perf %0d", composited_total, perf_total);
      errors++;
    end
    $display("samples %0d, composited %0d, terminated %0d, zero-density terminations %0d",
             samples_total, composited_total, terminated_total, term_zero);
    if (errors == 0) $display("PASS tb_compositor");
    else $error("FAIL tb_compositor: %0d errors", errors);
    $finish;
  end

endmodule
