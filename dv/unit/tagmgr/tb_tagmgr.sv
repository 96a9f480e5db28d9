`timescale 1ns / 1ps

module tb_tagmgr;
  import ftb_pkg::*;

  localparam int Slots = NUM_SLOTS;
  localparam int Tags = NUM_SLOTS * SEG_MAX;
  localparam int Quiet = MLP_QUIET_CYCLES;
  localparam int Watchdog = 3000;
  localparam int Groups = 32;
  // a flag seen at cycle t leaves the drain by cycle t + (slots per group + 2) x groups
  localparam int DrainBound = (Slots / Groups + 2) * Groups;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic                        enc_valid;
  logic                        enc_ready;
  enc_out_t                    enc;
  logic                        squash_valid;
  tag_t                        squash;
  logic       [     Slots-1:0] slot_dead;
  logic                        req_valid;
  logic                        req_ready;
  logic       [     TAG_W-1:0] req_tag;
  logic       [MLP_FEAT_W-1:0] req_feat;
  logic                        req_head;
  logic                        rsp_valid;
  logic       [     TAG_W-1:0] rsp_tag;
  logic       [ MLP_RSP_W-1:0] rsp_data;
  logic                        count_valid;
  seg_count_t                  count;
  logic                        done_valid;
  logic       [    SLOT_W-1:0] done_slot;
  logic                        pick_valid;
  logic                        pick_ready;
  pick_t                       pick;
  logic                        rb_rd_valid;
  tag_t                        rb_rd_tag;
  rb_entry_t                   rb_entry;
  logic                        handback_valid;
  handback_t                   handback;
  handback_t                   handback_port;
  logic                        tag_error;
  logic                        idle;
  logic                        perf_issue;
  logic                        perf_issue_proposal;
  logic                        perf_stall;
  logic       [           3:0] perf_squashed;
  logic                        perf_terminated;
  logic                        perf_term_last;

  ftb_tagmgr u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .rst_port_ni      (rst_n),
      .enc_valid_i      (enc_valid),
      .enc_ready_o      (enc_ready),
      .enc_i            (enc),
      .squash_valid_i   (squash_valid),
      .squash_i         (squash),
      .slot_dead_o      (slot_dead),
      .mlp_req_valid_o  (req_valid),
      .mlp_req_ready_i  (req_ready),
      .mlp_req_tag_o    (req_tag),
      .mlp_req_feat_o   (req_feat),
      .mlp_req_head_o   (req_head),
      .mlp_rsp_valid_i  (rsp_valid),
      .mlp_rsp_tag_i    (rsp_tag),
      .mlp_rsp_data_i   (rsp_data),
      .seg_count_valid_i(count_valid),
      .seg_count_i      (count),
      .seg_done_valid_o (done_valid),
      .seg_done_slot_o  (done_slot),
      .pick_valid_o     (pick_valid),
      .pick_ready_i     (pick_ready),
      .pick_o           (pick),
      .rb_rd_valid_i    (rb_rd_valid),
      .rb_rd_tag_i      (rb_rd_tag),
      .rb_rd_entry_o    (rb_entry),
      .handback_valid_i (handback_valid),
      .handback_i       (handback_port),
      .tag_error_o      (tag_error),
      .idle_o           (idle),
      .perf_issue_o     (perf_issue),
      .perf_issue_proposal_o(perf_issue_proposal),
      .perf_stall_o     (perf_stall),
      .perf_squashed_o  (perf_squashed),
      .perf_terminated_o(perf_terminated),
      .perf_term_last_o (perf_term_last)
  );

  // slot groups as the compositor registers them, zero without a hand-back
  always_comb begin
    handback_port = handback;
    handback_port.hot_high = '0;
    handback_port.hot_low = '0;
    if (handback_valid) begin
      handback_port.hot_high[int'(handback.slot) / HB_LOW_N] = 1'b1;
      handback_port.hot_low[int'(handback.slot) % HB_LOW_N] = 1'b1;
    end
  end

  // knobs
  int mlp_latency = 0;  // 0 random, otherwise fixed
  int ready_pct = 100;
  int pick_pct = 100;
  int term_pct = 0;
  int zero_pct = 10;
  int fixed_n = -1;
  bit in_order = 1'b0;
  bit race_term = 1'b0;
  bit count_with = 1'b0;
  bit count_now = 1'b0;
  int slot_limit = Slots;
  int max_open = 64;
  int segments_left = 0;
  bit sending = 1'b0;

  // per-tag and per-slot reference state
  typedef enum int {
    NotSent,
    Queued,
    InFlight,
    Returned,
    Squashed
  } tag_state_e;
  tag_state_e             tstate                  [ Tags];
  longint                 ret_edge                [ Tags];
  logic       [     63:0] ret_data                [ Tags];
  logic       [     23:0] smp_t                   [ Tags];
  logic       [     23:0] smp_delta               [ Tags];
  logic                   smp_head                [ Tags];
  longint                 release_at              [ Tags];
  bit                     hold                    [ Tags];

  bit                     seg_open                [Slots];
  int                     seg_n                   [Slots];
  int                     seg_sent                [Slots];
  bit                     seg_count_sent          [Slots];
  bit                     count_driven            [Slots];
  int                     count_slot_now;
  int                     seg_next                [Slots];
  int                     seg_composited          [Slots];
  int                     seg_squash_expect       [Slots];
  bit                     seg_dead                [Slots];
  int                     race_offset             [Slots];
  longint                 count_at                [Slots];
  int                     open_slots              [    $];
  int                     count_q                 [    $];

  // mlp
  int                     due                     [longint][$];
  int                     outstanding = 0;
  int                     landing = 0;
  int                     tokens = 0;
  int                     max_outstanding = 0;

  // compositor model, one picked slot at a time
  bit                     c_busy = 1'b0;
  int                     c_slot;
  int                     c_pick_idx;
  int                     c_read_idx;
  int                     c_good;
  bit                     c_stop;
  int                     c_pending;
  longint                 c_hb_at = -1;
  longint                 read_edge               [    $];
  tag_t                   read_tag                [    $];

  longint                 cycle = 0;
  longint                 last_progress = 0;
  int                     errors = 0;
  int                     issued = 0;
  int                     composited = 0;
  int                     squashed = 0;
  int                     perf_squash_total = 0;
  int                     perf_issue_total = 0;
  int                     perf_proposal_total = 0;
  int                     issued_proposal = 0;
  bit                     stalled_prev = 1'b0;
  logic       [TAG_W:0]   stalled_request;
  int                     tag_errors_seen = 0;
  int                     tag_errors_expected = 0;
  int                     segments_done = 0;
  int                     race_done               [int];
  int                     cover_count_before = 0;
  int                     cover_count_after = 0;
  int                     cover_squash_rsp = 0;
  int                     cover_count_with = 0;
  int                     cover_count_after_term = 0;
  int                     cover_zero_n = 0;
  int                     cover_drop_valid = 0;
  int                     cover_rsp_at_term = 0;
  int                     terminations = 0;
  int                     term_last_expected = 0;
  int                     perf_terminated_total = 0;
  int                     perf_term_last_total = 0;
  longint                 wake_since              [Slots];
  longint                 done_since              [Slots];
  logic       [Slots-1:0] wake_prev = '0;
  logic       [Slots-1:0] done_prev = '0;
  longint                 wake_worst = 0;
  longint                 done_worst = 0;
  longint                 count_edge              [Slots];
  longint                 stream_high_wait = -1;
  logic       [TAG_W-1:0] bogus_tag;
  bit                     send_bogus = 1'b0;
  bit                     rsp_busy = 1'b0;
  int                     rsp_slot_now = -1;
  longint                 bogus_edge = -10;
  bit                     quiet_noise = 1'b0;

  function automatic int tag_of(int slot, int idx);
    return slot * SEG_MAX + idx;
  endfunction

  task automatic fail(string msg);
    $error("%0d: %s", cycle, msg);
    errors++;
  endtask

  task automatic open_segment(int slot, int n, int offset);
    seg_open[slot] = 1'b1;
    seg_n[slot] = n;
    seg_sent[slot] = 0;
    seg_count_sent[slot] = 1'b0;
    count_driven[slot] = 1'b0;
    seg_next[slot] = 0;
    seg_composited[slot] = 0;
    seg_squash_expect[slot] = 0;
    seg_dead[slot] = 1'b0;
    race_offset[slot] = offset;
    for (int i = 0; i < SEG_MAX; i++) begin
      tstate[tag_of(slot, i)] = NotSent;
      hold[tag_of(slot, i)] = (offset != 99) && (i == 1);
      release_at[tag_of(slot, i)] = -1;
      smp_t[tag_of(slot, i)] = 24'($urandom);
      smp_delta[tag_of(slot, i)] = 24'($urandom);
      smp_head[tag_of(slot, i)] = 1'($urandom);
    end
    // n before, with or after the samples
    if (count_now) count_at[slot] = cycle;
    else case ($urandom % 3)
      0: count_at[slot] = cycle;
      1: count_at[slot] = cycle + $urandom % 64;
      default: count_at[slot] = cycle + $urandom % 1200;
    endcase
    open_slots.push_back(slot);
  endtask

  function automatic int free_slot();
    int first;
    first = $urandom % slot_limit;
    for (int k = 0; k < slot_limit; k++) begin
      int s;
      s = (first + k) % slot_limit;
      if (!seg_open[s] && race_offset[s] == 99) return s;
    end
    return -1;
  endfunction

  task automatic deliver(int t);
    rsp_valid <= 1'b1;
    rsp_tag   <= TAG_W'(t);
    ret_data[t] = {$urandom, $urandom};
    rsp_data <= ret_data[t];
    ret_edge[t] = cycle;
    landing++;
    rsp_busy  = 1'b1;
    rsp_slot_now = t / SEG_MAX;
    tstate[t] = seg_dead[t/SEG_MAX] ? Squashed : Returned;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      enc_valid <= 1'b0;
      squash_valid <= 1'b0;
      rsp_valid <= 1'b0;
      count_valid <= 1'b0;
      rb_rd_valid <= 1'b0;
      handback_valid <= 1'b0;
      pick_ready <= 1'b0;
      req_ready <= 1'b0;
    end else begin
      cycle++;

      // quiet window: no request, noise responses ignored
      if (cycle <= Quiet && req_valid) fail("request in the quiet window");
      if (tag_error) begin
        tag_errors_seen++;
        if (cycle != bogus_edge + 3) fail("unexpected tag error");
      end

      if (perf_issue) perf_issue_total++;
      if (perf_issue_proposal) perf_proposal_total++;

      // a stalled request keeps its tag and head
      if (stalled_prev && !(req_valid && {req_tag, req_head} == stalled_request))
        fail("stalled request changed");
      stalled_prev = req_valid && !req_ready;
      stalled_request = {req_tag, req_head};
      if (perf_terminated) perf_terminated_total++;
      if (perf_term_last) perf_term_last_total++;

      // drain latency from the slot's flag to the ready queue push or the accounting strobe
      if (|(u_dut.slot_wake & ~wake_prev)) begin
        for (int s = 0; s < Slots; s++) if (u_dut.slot_wake[s] && !wake_prev[s]) wake_since[s] = cycle;
      end
      if (|(u_dut.slot_done & ~done_prev)) begin
        for (int s = 0; s < Slots; s++) if (u_dut.slot_done[s] && !done_prev[s]) done_since[s] = cycle;
      end
      wake_prev = u_dut.slot_wake;
      done_prev = u_dut.slot_done;
      if (u_dut.wake_out_valid) begin
        longint wait_cycles;
        wait_cycles = cycle - wake_since[u_dut.wake_out_slot];
        if (wait_cycles > wake_worst) wake_worst = wait_cycles;
        if (wait_cycles > DrainBound) fail($sformatf("slot %0d waited %0d cycles for the ready queue", u_dut.wake_out_slot, wait_cycles));
      end
      if (done_valid) begin
        longint wait_cycles;
        wait_cycles = cycle - done_since[done_slot];
        if (wait_cycles > done_worst) done_worst = wait_cycles;
        if (wait_cycles > DrainBound) fail($sformatf("slot %0d waited %0d cycles for its accounting strobe", done_slot, wait_cycles));
        if (done_slot == Slots - 1 && slot_limit < Slots) stream_high_wait = cycle - count_edge[done_slot];
      end
      perf_squash_total += perf_squashed;

      // request handshake
      if (req_valid && req_ready) begin
        int t;
        t = req_tag;
        issued++;
        outstanding++;
        // a response landing in the handshake cycle still counts
        if (outstanding > MLP_MAX_OUT) fail($sformatf("%0d outstanding", outstanding));
        if (outstanding > max_outstanding) max_outstanding = outstanding;
        if (tstate[t] != Queued) fail($sformatf("tag %0d issued in state %0d", t, tstate[t]));
        if (req_head !== smp_head[t])
          fail($sformatf("tag %0d issued with head %b, sample head %b", t, req_head, smp_head[t]));
        if (req_head) issued_proposal++;
        tstate[t] = InFlight;
        if (!hold[t]) begin
          longint at;
          at = cycle + ((mlp_latency != 0) ? mlp_latency - 2 : $urandom % 400);
          due[at].push_back(t);
        end
      end
      outstanding -= landing;
      landing = 0;
      req_ready <= ($urandom % 100) < ready_pct;

      // ray table: open segments, counts one a cycle
      if (sending && segments_left > 0 && open_slots.size() < max_open) begin
        int s;
        s = free_slot();
        if (s >= 0) begin
          segments_left--;
          open_segment(
              s,
              (fixed_n >= 0) ? fixed_n : (($urandom % 100) < zero_pct) ? 0 : 1 + $urandom % SEG_MAX,
              99);
        end
      end
      count_valid <= 1'b0;
      count_slot_now = -1;
      foreach (open_slots[k]) begin
        int s;
        s = open_slots[k];
        if (!seg_count_sent[s] && count_at[s] <= cycle) begin
          count_q.push_back(s);
          seg_count_sent[s] = 1'b1;
        end
      end
      if (count_q.size() > 0) begin
        int s;
        s = count_q.pop_front();
        count_valid <= 1'b1;
        count.slot  <= SLOT_W'(s);
        count.count <= CNT_W'(seg_n[s]);
        count_driven[s] = 1'b1;
        count_edge[s] = cycle;
        count_slot_now = s;
        if (seg_dead[s]) cover_count_after_term++;
        if (seg_n[s] == 0) cover_zero_n++;
        if (seg_sent[s] == 0 && seg_n[s] > 0) cover_count_before++;
        if (seg_next[s] == seg_n[s] && seg_n[s] > 0) cover_count_after++;
      end

      // encoder: next sample in order, squash tokens for dead slots
      rsp_valid <= 1'b0;
      rsp_busy = 1'b0;
      rsp_slot_now = -1;
      if (enc_valid && enc_ready) begin
        tstate[tag_of(enc.tag.slot, enc.tag.idx)] = Queued;
      end
      squash_valid <= 1'b0;
      if (!(enc_valid && !enc_ready)) begin
        enc_valid <= 1'b0;
        for (int k = 0; k < open_slots.size(); k++) begin
          int s;
          int idx;
          s   = open_slots[in_order?k : $urandom%open_slots.size()];
          idx = seg_sent[s];
          if (idx < seg_n[s]) begin
            if (slot_dead[s]) begin
              squash_valid <= 1'b1;
              squash.slot  <= SLOT_W'(s);
              squash.idx   <= IDX_W'(idx);
              tstate[tag_of(s, idx)] = Squashed;
              seg_sent[s]++;
              tokens++;
              // a response of the slot lands with the token
              for (int i = 0; i < SEG_MAX; i++) begin
                if (!rsp_busy && tstate[tag_of(s, i)] == InFlight) begin
                  deliver(tag_of(s, i));
                  cover_squash_rsp++;
                end
              end
            end else begin
              enc_valid <= 1'b1;
              enc.tag.slot <= SLOT_W'(s);
              enc.tag.idx <= IDX_W'(idx);
              enc.t <= smp_t[tag_of(s, idx)];
              enc.delta <= smp_delta[tag_of(s, idx)];
              enc.head <= smp_head[tag_of(s, idx)];
              enc.feat <= {16{$urandom}};
              tstate[tag_of(s, idx)] = Queued;
              seg_sent[s]++;
            end
            break;
          end
        end
      end

      // responses, one a cycle, held tags on release
      if (rsp_busy) begin
        if (due.exists(cycle)) begin
          for (int k = 0; k < due[cycle].size(); k++) due[cycle+1].push_back(due[cycle][k]);
          due.delete(cycle);
        end
      end else if (quiet_noise && cycle < Quiet - 2) begin
        rsp_valid <= 1'b1;
        rsp_tag   <= TAG_W'($urandom);
        rsp_data  <= {$urandom, $urandom};
      end else if (send_bogus) begin
        if (due.exists(cycle)) begin
          for (int k = 0; k < due[cycle].size(); k++) due[cycle+1].push_back(due[cycle][k]);
          due.delete(cycle);
        end
        rsp_valid <= 1'b1;
        rsp_tag   <= bogus_tag;
        send_bogus = 1'b0;
        bogus_edge = cycle;
      end else begin
        int t;
        t = -1;
        foreach (release_at[i]) begin
          if (release_at[i] >= 0 && release_at[i] <= cycle && tstate[i] == InFlight) t = i;
        end
        if (t < 0 && due.exists(cycle)) begin
          t = due[cycle].pop_front();
          for (int k = 0; k < due[cycle].size(); k++) due[cycle+1].push_back(due[cycle][k]);
          due.delete(cycle);
        end else if (due.exists(cycle)) begin
          for (int k = 0; k < due[cycle].size(); k++) due[cycle+1].push_back(due[cycle][k]);
          due.delete(cycle);
        end
        if (t >= 0 && tstate[t] == InFlight) deliver(t);
      end

      // return buffer results, checked against the response history
      if (read_edge.size() > 0 && read_edge[0] == cycle - 3) begin
        longint re;
        tag_t rt;
        int t;
        bit expect_valid;
        re = read_edge.pop_front();
        rt = read_tag.pop_front();
        t = tag_of(rt.slot, rt.idx);
        expect_valid = (tstate[t] == Returned) && ret_edge[t] <= re - 2;
        if (rb_entry.valid !== expect_valid) begin
          fail($sformatf(
               "entry %0d.%0d valid %b, expected %b", rt.slot, rt.idx, rb_entry.valid, expect_valid
               ));
        end
        if (rb_entry.valid && (rb_entry.result !== ret_data[t] || rb_entry.t !== smp_t[t]
            || rb_entry.delta !== smp_delta[t] || rb_entry.head !== smp_head[t])) begin
          fail($sformatf("entry %0d.%0d data", rt.slot, rt.idx));
        end
        c_pending--;
        if (!c_stop) begin
          if (rb_entry.valid) c_good++;
          else c_stop = 1'b1;
        end
      end

      // compositor: pick, reads one a cycle, hand-back
      rb_rd_valid <= 1'b0;
      handback_valid <= 1'b0;
      if (pick_valid && pick_ready) begin
        int s;
        s = pick.slot;
        if (c_busy) fail("pick while busy");
        if (!seg_open[s] || seg_dead[s] || pick.idx != seg_next[s]) begin
          fail($sformatf("pick of slot %0d index %0d, next %0d", s, pick.idx, seg_next[s]));
        end
        c_busy = 1'b1;
        c_slot = s;
        c_pick_idx = pick.idx;
        c_read_idx = pick.idx;
        c_good = 0;
        c_stop = 1'b0;
        c_pending = 0;
        c_hb_at = -1;
      end
      if (c_busy && c_hb_at < 0) begin
        if (!c_stop && c_read_idx < SEG_MAX && c_read_idx - c_pick_idx - c_good < 3) begin
          rb_rd_valid <= 1'b1;
          rb_rd_tag.slot <= SLOT_W'(c_slot);
          rb_rd_tag.idx <= IDX_W'(c_read_idx);
          read_edge.push_back(cycle);
          read_tag.push_back('{slot: SLOT_W'(c_slot), idx: IDX_W'(c_read_idx)});
          c_read_idx++;
          c_pending++;
        end else if (c_pending == 0) begin
          // hand-back after a delay, racing a held response when directed
          c_hb_at = cycle + 4 + $urandom % 3;
          if (race_offset[c_slot] != 99 && c_stop) begin
            int t;
            t = tag_of(c_slot, c_pick_idx + c_good);
            if (hold[t] && release_at[t] < 0) begin
              c_hb_at = cycle + 4;
              release_at[t] = c_hb_at + race_offset[c_slot];
              race_done[race_offset[c_slot]]++;
            end
          end
        end
      end
      if (c_busy && c_hb_at == cycle) begin
        bit term;
        term = (c_good > 0) && ((($urandom % 100) < term_pct) || (race_term && race_offset[c_slot] != 99));
        // the count lands with the hand-back when directed and the count port is free
        if (count_with && !count_driven[c_slot] && count_slot_now < 0) begin
          foreach (count_q[k]) begin
            if (count_q[k] == c_slot) begin
              count_q.delete(k);
              break;
            end
          end
          seg_count_sent[c_slot] = 1'b1;
          count_driven[c_slot] = 1'b1;
          count_edge[c_slot] = cycle;
          count_valid <= 1'b1;
          count.slot <= SLOT_W'(c_slot);
          count.count <= CNT_W'(seg_n[c_slot]);
          cover_count_with++;
        end
        if (term) begin
          terminations++;
          if (count_driven[c_slot] && c_pick_idx + c_good == seg_n[c_slot]) term_last_expected++;
          if (rsp_busy && rsp_slot_now == c_slot) cover_rsp_at_term++;
        end
        handback_valid <= 1'b1;
        handback.slot <= SLOT_W'(c_slot);
        handback.next_idx <= CNT_W'(c_pick_idx + c_good);
        handback.composited <= CNT_W'(c_good);
        handback.terminate <= term;
        for (int i = c_pick_idx; i < c_pick_idx + c_good; i++) begin
          if (tstate[tag_of(c_slot, i)] != Returned) fail("composited a sample not returned");
        end
        composited += c_good;
        seg_composited[c_slot] += c_good;
        seg_next[c_slot] = c_pick_idx + c_good;
        if (term) begin
          seg_dead[c_slot] = 1'b1;
          for (int i = seg_next[c_slot]; i < seg_n[c_slot]; i++) begin
            if (tstate[tag_of(c_slot, i)] == Returned) begin
              tstate[tag_of(c_slot, i)] = Squashed;
              cover_drop_valid++;
            end
          end
        end
        c_busy = 1'b0;
        last_progress = cycle;
      end
      pick_ready <= !c_busy && (($urandom % 100) < pick_pct);

      // accounting strobe, once per segment
      if (done_valid) begin
        int s;
        s = done_slot;
        last_progress = cycle;
        if (!seg_open[s]) begin
          fail($sformatf("segment done for slot %0d with none open", s));
        end else begin
          int sq;
          sq = 0;
          for (int i = 0; i < seg_n[s]; i++) begin
            if (tstate[tag_of(s, i)] == Squashed) sq++;
            else if (i >= seg_next[s]) fail($sformatf("slot %0d index %0d not settled", s, i));
          end
          if (!seg_count_sent[s] || seg_composited[s] + sq != seg_n[s] || seg_sent[s] != seg_n[s]) begin
            fail($sformatf(
                 "slot %0d done early: n %0d composited %0d squashed %0d",
                 s,
                 seg_n[s],
                 seg_composited[s],
                 sq
                 ));
          end
          squashed += sq;
          seg_open[s] = 1'b0;
          race_offset[s] = 99;
          segments_done++;
          foreach (open_slots[k]) begin
            if (open_slots[k] == s) begin
              open_slots.delete(k);
              break;
            end
          end
        end
      end

      if (cycle - last_progress > Watchdog && open_slots.size() > 0) begin
        $error("watchdog: no progress for %0d cycles, %0d segments open", Watchdog,
               open_slots.size());
        foreach (open_slots[k]) begin
          int s;
          s = open_slots[k];
          $display(
              "slot %0d n %0d sent %0d next %0d dead %b count %b race %0d busy %b/%0d states %0d %0d %0d",
              s, seg_n[s], seg_sent[s], seg_next[s], seg_dead[s], seg_count_sent[s], race_offset[s],
              c_busy, c_slot, tstate[tag_of(s, 0)], tstate[tag_of(s, 1)], tstate[tag_of(s, 2)]);
        end
        $finish;
      end
    end
  end

  task automatic drain();
    while (open_slots.size() > 0 || segments_left > 0) @(posedge clk);
    repeat (20) @(posedge clk);
  endtask

  initial begin
    longint start;
    int issued_start;
    int fixed_latencies[2] = '{255, 256};
    for (int s = 0; s < Slots; s++) begin
      seg_open[s] = 1'b0;
      race_offset[s] = 99;
    end
    for (int t = 0; t < Tags; t++) begin
      tstate[t] = NotSent;
      release_at[t] = -1;
    end
    enc = '0;
    squash = '0;
    count = '0;
    rb_rd_tag = '0;
    handback = '0;
    rsp_tag = '0;
    rsp_data = '0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    #0.5;
    if (idle !== 1'b1) fail("not idle in the first cycle after reset");

    // quiet window with response noise
    quiet_noise = 1'b1;
    repeat (Quiet + 4) @(posedge clk);
    quiet_noise = 1'b0;
    if (tag_errors_seen != 0) fail("tag error in the quiet window");
    if (!idle) fail("not idle after reset");

    // unexpected tag
    bogus_tag  = TAG_W'(1234);
    send_bogus = 1'b1;
    tag_errors_expected++;
    repeat (4) @(posedge clk);
    if (tag_errors_seen != 1)
      fail($sformatf("%0d tag errors for one unexpected tag", tag_errors_seen));

    // a return at every offset around a hand-back of the same slot
    last_progress = cycle;
    sending = 1'b0;
    for (int d = -3; d <= 3; d++) begin
      for (int rep = 0; rep < 4; rep++) begin
        int s;
        s = 16 * (d + 3) + rep;
        open_segment(s, 2 + rep % 3, d);
        if (rep == 0) count_at[s] = cycle;
      end
    end
    drain();
    for (int d = -3; d <= 3; d++) begin
      if (!race_done.exists(d) || race_done[d] == 0)
        fail($sformatf("race offset %0d not reached", d));
    end

    // the same with every hand-back terminating, so a response lands at every offset
    // around a termination of its slot
    race_done.delete();
    race_term = 1'b1;
    for (int d = -3; d <= 3; d++) begin
      for (int rep = 0; rep < 4; rep++) begin
        int s;
        s = 16 * (d + 3) + rep + 200;
        open_segment(s, 2 + rep % 3, d);
        if (rep == 0) count_at[s] = cycle;
      end
    end
    drain();
    race_term = 1'b0;
    for (int d = -3; d <= 3; d++) begin
      if (!race_done.exists(d) || race_done[d] == 0)
        fail($sformatf("race offset %0d around a termination not reached", d));
    end
    if (cover_rsp_at_term == 0) fail("no response in the cycle of its slot's termination");

    // random traffic with counts before, with and after the samples, n = 0 and squashes
    sending = 1'b1;
    term_pct = 20;
    ready_pct = 70;
    pick_pct = 60;
    max_open = 200;
    segments_left = 3000;
    drain();

    // counts landing with the hand-back
    count_with = 1'b1;
    segments_left = 1500;
    drain();
    count_with = 1'b0;
    term_pct = 0;

    // accounting drain under a stream of n = 0 segments on low slots, one a cycle, with
    // one segment of the highest slot among them
    slot_limit = 64;
    fixed_n = 0;
    count_now = 1'b1;
    max_open = 64;
    segments_left = 4000;
    repeat (500) @(posedge clk);
    slot_limit = Slots;
    open_segment(Slots - 1, 0, 99);
    slot_limit = 64;
    drain();
    $display("highest slot accounted %0d cycles after its count", stream_high_wait - 1);
    if (stream_high_wait < 0 || stream_high_wait - 1 > DrainBound + 1)
      fail($sformatf("highest slot waited %0d cycles under a low-slot stream", stream_high_wait - 1));
    slot_limit = Slots;
    fixed_n = -1;
    count_now = 1'b0;

    // fixed latencies of 255 and 256 cycles, handshake and response cycles both counted:
    // a credit returns in the cycle after its response and is used by a request shown in
    // the cycle after that, so each credit comes round every latency + 1 cycles
    ready_pct = 100;
    pick_pct = 100;
    in_order = 1'b1;
    fixed_n = SEG_MAX;
    max_open = 1000;
    segments_left = 2000;
    foreach (fixed_latencies[k]) begin
      longint window;
      longint expected;
      mlp_latency = fixed_latencies[k];
      repeat (1200) @(posedge clk);
      start = cycle;
      issued_start = issued;
      repeat (3000) @(posedge clk);
      window = cycle - start;
      expected = (mlp_latency + 1 <= MLP_MAX_OUT) ? window : window * MLP_MAX_OUT / (mlp_latency + 1);
      $display("issue rate at a fixed latency of %0d: %0d in %0d cycles, %0d expected, %0d outstanding at most",
               mlp_latency, issued - issued_start, window, expected, max_outstanding);
      $display("METRIC mlp_fixed%0d_unit_issue_rate %0.4f", mlp_latency,
               real'(issued - issued_start) / real'(window));
      if (issued - issued_start > expected + 1 || issued - issued_start < expected - 1)
        fail($sformatf("%0d issued at a latency of %0d in %0d cycles, %0d expected", issued - issued_start,
                       mlp_latency, window, expected));
    end

    // a response with a tag that is not outstanding while every credit is taken must not
    // let a request past the limit, which every handshake checks
    begin
      int s;
      int errors_before;
      s = free_slot();
      race_offset[s] = 98;
      bogus_tag = TAG_W'(tag_of(s, 0));
      errors_before = tag_errors_seen;
      send_bogus = 1'b1;
      tag_errors_expected++;
      repeat (8) @(posedge clk);
      if (tag_errors_seen != errors_before + 1) fail("tag error at full credit");
      race_offset[s] = 99;
    end
    sending = 1'b0;
    segments_left = 0;
    drain();

    repeat (20) @(posedge clk);
    if (!idle) fail("not idle at the end");
    if (issued != composited + squashed - tokens) begin
      fail($sformatf(
           "issued %0d, composited %0d, squashed after issue %0d",
           issued,
           composited,
           squashed - tokens
           ));
    end
    if (perf_issue_total != issued)
      fail($sformatf("perf issue %0d, issued %0d", perf_issue_total, issued));
    $display("issued with head 1: %0d of %0d (perf %0d)", issued_proposal, issued,
             perf_proposal_total);
    if (perf_proposal_total != issued_proposal)
      fail($sformatf("perf proposal %0d, issued with head 1 %0d", perf_proposal_total,
                     issued_proposal));
    if (issued_proposal == 0 || issued_proposal == issued) fail("head coverage");
    if (perf_squash_total != squashed)
      fail($sformatf("perf squashed %0d, expected %0d", perf_squash_total, squashed));
    if (tag_errors_seen != tag_errors_expected) fail("tag error count");
    if (max_outstanding != MLP_MAX_OUT)
      fail($sformatf("outstanding peaked at %0d", max_outstanding));
    $display(
        "segments %0d, issued %0d, composited %0d, squashed %0d, count before %0d, after %0d, squash with response %0d",
        segments_done, issued, composited, squashed, cover_count_before, cover_count_after,
        cover_squash_rsp);
    if (cover_count_before == 0 || cover_count_after == 0 || cover_squash_rsp == 0)
      fail("race coverage");
    $display(
        "count with hand-back %0d, after termination %0d, n = 0 %0d, valid entries dropped %0d",
        cover_count_with, cover_count_after_term, cover_zero_n, cover_drop_valid);
    if (cover_count_with == 0 || cover_count_after_term == 0 || cover_zero_n == 0 || cover_drop_valid == 0)
      fail("termination coverage");
    $display("terminations %0d (perf %0d), on the last sample with n known %0d (perf %0d)",
             terminations, perf_terminated_total, term_last_expected, perf_term_last_total);
    if (perf_terminated_total != terminations || perf_term_last_total != term_last_expected)
      fail("termination counts");
    if (term_last_expected == 0) fail("no termination on the last sample with n known");
    $display("drain waits at most %0d cycles to the ready queue, %0d to the accounting strobe, bound %0d",
             wake_worst, done_worst, DrainBound);
    if (errors == 0) $display("PASS tb_tagmgr");
    else $error("FAIL tb_tagmgr: %0d errors", errors);
    $finish;
  end

endmodule
