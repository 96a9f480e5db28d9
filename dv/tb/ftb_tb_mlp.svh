typedef struct {
  bit [12:0] tag;
  bit [63:0] data;
  longint    due;
  longint    issued;
  bit        stale;
  bit        dead;
} mlp_rsp_t;

class mlp_model;

  virtual ftb_mlp_if vif;
  virtual ftb_ctl_if ctl;

  // knobs
  int unsigned lat_min = 40;
  int unsigned lat_max = 256;
  bit          pick_random = 1;
  int unsigned ready_pct = 100;
  bit          reset_with_block = 1;

  // every response in the cycle of its own request handshake (latency 1)
  bit          same_cycle;
  longint unsigned same_cycle_responses;

  // state
  mlp_rsp_t    pending[$];
  bit          outstanding[bit [12:0]];
  bit          head_of[bit [12:0]];
  longint      issued_at[bit [12:0]];
  longint      delivered_at[bit [12:0]];
  bit          delivering;
  bit [12:0]   delivering_tag;
  bit          delivering_stale;
  bit          delivering_injected;
  longint      cyc;

  // stimulus for the unexpected tag check
  bit          inject_request;
  bit [12:0]   inject_tag;
  int unsigned injected;

  // stability of a pending request
  bit          req_wait;
  bit [12:0]   req_tag_q;
  bit [511:0]  req_feat_q;
  bit          req_head_q;

  // statistics
  longint unsigned handshakes;
  longint unsigned proposal_handshakes;
  longint unsigned main_handshakes;
  longint unsigned responses;
  longint unsigned stall_cycles;
  longint      first_hs;
  longint      last_hs;
  int unsigned max_outstanding;
  longint      hs_mark[$];
  int unsigned stale_left;
  int unsigned stale_in_window;
  int unsigned stale_dead;
  int unsigned stale_dead_delivered;
  int unsigned dead_age = 32;
  longint      last_stale_delivery;
  longint unsigned lat_sum;
  int unsigned lat_peak;

  localparam int unsigned MARK_EVERY = 64;

  function new(virtual ftb_mlp_if vif, virtual ftb_ctl_if ctl);
    this.vif = vif;
    this.ctl = ctl;
  endfunction

  function automatic void set_latency(string profile);
    case (profile)
      "fixed256": begin lat_min = 256; lat_max = 256; pick_random = 0; end
      "short":    begin lat_min = 40;  lat_max = 60;  pick_random = 1; end
      "inorder":  begin lat_min = 40;  lat_max = 256; pick_random = 0; end
      "reset":    begin lat_min = 40;  lat_max = 180; pick_random = 0; end
      default:    begin lat_min = 40;  lat_max = 256; pick_random = 1; end
    endcase
  endfunction

  function automatic void clear_stats();
    handshakes = 0;
    proposal_handshakes = 0;
    main_handshakes = 0;
    responses = 0;
    stall_cycles = 0;
    first_hs = -1;
    last_hs = -1;
    max_outstanding = 0;
    hs_mark.delete();
    lat_sum = 0;
    lat_peak = 0;
  endfunction

  function automatic int unsigned count_outstanding();
    return outstanding.num();
  endfunction

  // outstanding requests of one head, 1 for proposal samples
  function automatic int unsigned count_outstanding_head(bit head);
    int unsigned count = 0;
    foreach (outstanding[tag]) if (head_of.exists(tag) && head_of[tag] == head) count++;
    return count;
  endfunction

  // Outstanding requests of slots whose index 0 response came back at least
  // age cycles ago, after the request was issued. The slot cannot have been
  // freed and reused in between, so with a threshold that ends every ray at
  // its first sample these requests belong to dead slots.
  function automatic bit is_dead(bit [12:0] tag, int unsigned age);
    bit [12:0] first = {tag[12:3], 3'd0};
    return tag[2:0] != 0 && outstanding.exists(tag) && delivered_at.exists(first) &&
           delivered_at[first] >= issued_at[tag] && delivered_at[first] + age <= cyc;
  endfunction

  function automatic int unsigned count_dead_outstanding(int unsigned age);
    int unsigned dead = 0;
    foreach (outstanding[tag]) if (is_dead(tag, age)) dead++;
    return dead;
  endfunction

  // handshakes per cycle between the 10th and 90th percentile of the requests
  function automatic real steady_rate();
    int lo, hi;
    if (hs_mark.size() < 10) return 0.0;
    lo = hs_mark.size() / 10;
    hi = hs_mark.size() - 1 - hs_mark.size() / 10;
    if (hs_mark[hi] == hs_mark[lo]) return 0.0;
    return real'((hi - lo) * MARK_EVERY) / real'(hs_mark[hi] - hs_mark[lo]);
  endfunction

  // every response not yet delivered now belongs to a sample issued before the
  // reset; those of dead slots are counted as they are delivered
  function automatic void mark_stale();
    if (stale_left == 0 && pending.size() > 0) begin
      stale_dead = 0;
      stale_dead_delivered = 0;
      foreach (pending[i]) begin
        pending[i].dead = is_dead(pending[i].tag, dead_age);
        if (pending[i].dead) stale_dead++;
      end
    end
    foreach (pending[i]) pending[i].stale = 1;
    stale_left = pending.size();
  endfunction

  function automatic bit [63:0] shade(bit [511:0] feat, bit head);
    bit [63:0] result;
    ftb_mlp_eval_head(feat, head, result);
    return result;
  endfunction

  function automatic void count_head(bit head);
    if (head) proposal_handshakes++;
    else main_handshakes++;
  endfunction

  task automatic drive();
    int pick;
    if (ctl.rst_n !== 1'b1) begin
      if (reset_with_block) begin
        pending.delete();
        outstanding.delete();
        head_of.delete();
        issued_at.delete();
        stale_left = 0;
      end else begin
        mark_stale();
      end
    end
    vif.req_ready = (ctl.rst_n === 1'b1) ? chance(ready_pct) : 1'($urandom());
    delivering = 0;
    delivering_injected = 0;

    if (inject_request) begin
      bit [12:0] tag = inject_tag;
      while (outstanding.exists(tag) || (vif.req_valid === 1'b1 && vif.req_tag == tag)) tag++;
      vif.rsp_valid = 1'b1;
      vif.rsp_tag   = tag;
      vif.rsp_data  = {16'h3C00, 16'h3C00, 16'h3C00, 16'h7C00};
      inject_request = 0;
      delivering_injected = 1;
      injected++;
      return;
    end

    if (same_cycle) begin
      if (ctl.rst_n === 1'b1 && vif.req_valid === 1'b1 && vif.req_ready) begin
        vif.rsp_valid    = 1'b1;
        vif.rsp_tag      = vif.req_tag;
        vif.rsp_data     = shade(vif.req_feat, vif.req_head);
        delivering       = 1;
        delivering_tag   = vif.req_tag;
        delivering_stale = 0;
      end else begin
        vif.rsp_valid = 1'b0;
        vif.rsp_tag   = 13'($urandom());
        vif.rsp_data  = {$urandom(), $urandom()};
      end
      return;
    end

    pick = -1;
    if (pick_random) begin
      foreach (pending[i])
        if (pending[i].due <= cyc + 1 && (pick < 0 || chance(30))) pick = i;
    end else if (pending.size() > 0 && pending[0].due <= cyc + 1) begin
      pick = 0;
    end
    if (pick >= 0) begin
      vif.rsp_valid = 1'b1;
      vif.rsp_tag   = pending[pick].tag;
      vif.rsp_data  = pending[pick].data;
      delivering       = 1;
      delivering_tag   = pending[pick].tag;
      delivering_stale = pending[pick].stale;
      if (pending[pick].stale) begin
        stale_left--;
        if (ctl.rst_n === 1'b1 && ctl.since_reset >= RELEASE_SAMPLES) begin
          stale_in_window++;
          if (pending[pick].dead) stale_dead_delivered++;
        end
        last_stale_delivery = cyc + 1;
      end else begin
        int unsigned latency = int'(cyc + 1 - pending[pick].issued);
        lat_sum += latency;
        if (latency > lat_peak) lat_peak = latency;
      end
      pending.delete(pick);
    end else begin
      vif.rsp_valid = 1'b0;
      vif.rsp_tag   = 13'($urandom());
      vif.rsp_data  = {$urandom(), $urandom()};
    end
  endtask

  task automatic sample();
    bit hs;
    cyc++;

    if (delivering) begin
      responses++;
      delivered_at[delivering_tag] = cyc;
      if (outstanding.exists(delivering_tag)) begin
        outstanding.delete(delivering_tag);
        head_of.delete(delivering_tag);
        issued_at.delete(delivering_tag);
      end
    end

    if (ctl.since_reset <= RELEASE_SAMPLES) begin
      if (vif.req_valid !== 1'b0) tb_fail("mlp_req_valid_o high in reset");
      req_wait = 0;
      return;
    end

    if ($isunknown(vif.req_valid)) tb_fail("mlp_req_valid_o unknown");
    hs = vif.req_valid && vif.req_ready;
    if (vif.req_valid && !vif.req_ready) stall_cycles++;

    if (req_wait && (!vif.req_valid || vif.req_tag != req_tag_q || vif.req_feat != req_feat_q ||
                     vif.req_head !== req_head_q))
      tb_fail($sformatf("MLP request 0x%04h changed or dropped before ready", req_tag_q));

    if (hs && ctl.since_reset <= RELEASE_SAMPLES + MLP_QUIET_CYCLES)
      tb_fail($sformatf("MLP request %0d cycles after reset release, inside the quiet window",
                        ctl.since_reset - RELEASE_SAMPLES));

    if (vif.req_valid && $isunknown(vif.req_head))
      tb_fail($sformatf("mlp_req_head_o unknown with the request of tag 0x%04h", vif.req_tag));

    if (hs && same_cycle) begin
      if (!delivering || delivering_tag != vif.req_tag)
        tb_fail($sformatf("MLP request 0x%04h taken without its same-cycle response", vif.req_tag));
      if ($isunknown(vif.req_feat)) tb_fail($sformatf("MLP features unknown for tag 0x%04h", vif.req_tag));
      same_cycle_responses++;
      count_head(vif.req_head);
      if (handshakes == 0) first_hs = cyc;
      last_hs = cyc;
      handshakes++;
      if (handshakes % MARK_EVERY == 0) hs_mark.push_back(cyc);
      lat_sum += 1;
      if (lat_peak < 1) lat_peak = 1;
    end else if (hs) begin
      mlp_rsp_t rsp;
      bit [12:0] tag = vif.req_tag;
      if (outstanding.exists(tag))
        tb_fail($sformatf("MLP tag 0x%04h (slot %0d index %0d) reused while outstanding",
                          tag, tag[12:3], tag[2:0]));
      if ($isunknown(vif.req_feat)) tb_fail($sformatf("MLP features unknown for tag 0x%04h", tag));
      outstanding[tag] = 1;
      head_of[tag] = vif.req_head;
      issued_at[tag] = cyc;
      if (outstanding.num() > max_outstanding) max_outstanding = outstanding.num();
      if (outstanding.num() > MLP_MAX_OUT)
        tb_fail($sformatf("%0d MLP requests outstanding", outstanding.num()));
      rsp.tag    = tag;
      rsp.data   = shade(vif.req_feat, vif.req_head);
      rsp.due    = cyc + pick_range(lat_min, lat_max);
      rsp.issued = cyc;
      rsp.stale  = 0;
      rsp.dead   = 0;
      pending.push_back(rsp);
      count_head(vif.req_head);
      if (handshakes == 0) first_hs = cyc;
      last_hs = cyc;
      handshakes++;
      if (handshakes % MARK_EVERY == 0) hs_mark.push_back(cyc);
    end

    req_wait   = vif.req_valid && !vif.req_ready;
    req_tag_q  = vif.req_tag;
    req_feat_q = vif.req_feat;
    req_head_q = vif.req_head;
  endtask

  task automatic run();
    vif.req_ready = 1'b0;
    vif.rsp_valid = 1'b0;
    vif.rsp_tag   = '0;
    vif.rsp_data  = '0;
    clear_stats();
    forever begin
      @(negedge vif.clk);
      drive();
      #(SAMPLE_DELAY);
      sample();
    end
  endtask

endclass
