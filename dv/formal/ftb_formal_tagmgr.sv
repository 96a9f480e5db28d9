module ftb_formal_tagmgr
  import ftb_pkg::*;
#(
    parameter int unsigned NumSlots    = 8,
    parameter int unsigned SegMax      = 2,
    parameter int unsigned MaxOut      = 4,
    parameter int unsigned QuietCycles = 2
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 open_valid_i,
    input logic [   SLOT_W-1:0] open_slot_i,
    input logic [    CNT_W-1:0] open_count_i,
    input logic                 sample_valid_i,
    input tag_t                 sample_tag_i,
    input logic [    FIX_W-1:0] sample_t_i,
    input logic                 sample_head_i,
    input logic                 token_valid_i,
    input tag_t                 token_tag_i,
    input logic                 count_valid_i,
    input logic [   SLOT_W-1:0] count_slot_i,
    input logic                 mlp_req_ready_i,
    input logic                 mlp_rsp_valid_i,
    input tag_t                 mlp_rsp_tag_i,
    input logic [MLP_RSP_W-1:0] mlp_rsp_data_i,
    input logic                 pick_ready_i,
    input logic                 back_valid_i,
    input logic [   SLOT_W-1:0] back_slot_i,
    input logic [    CNT_W-1:0] back_count_i,
    input logic                 back_terminate_i,
    input logic                 rb_valid_i,
    input tag_t                 rb_tag_i
);

  localparam int unsigned SlotW = $clog2(NumSlots);
  localparam int unsigned IdxW = (SegMax > 1) ? $clog2(SegMax) : 1;
  localparam int unsigned CntW = $clog2(SegMax + 1);

  // unit under proof
  logic                      enc_valid;
  logic                      enc_ready;
  enc_out_t                  enc;
  logic                      squash_valid;
  tag_t                      squash;
  logic       [NumSlots-1:0] slot_dead;
  logic                      mlp_req_valid;
  logic       [   TAG_W-1:0] mlp_req_tag;
  logic                      mlp_req_head;
  logic                      rb_rd_valid;
  rb_entry_t                 rb_entry;
  logic                      seg_count_valid;
  seg_count_t                seg_count;
  logic                      seg_done_valid;
  logic       [  SLOT_W-1:0] seg_done_slot;
  logic                      pick_valid;
  logic                      pick_ready;
  pick_t                     pick;
  logic                      handback_valid;
  handback_t                 handback;

  ftb_tagmgr #(
      .NumSlots   (NumSlots),
      .SegMax     (SegMax),
      .MaxOut     (MaxOut),
      .QuietCycles(QuietCycles)
  ) u_tagmgr (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .rst_port_ni      (rst_ni),
      .enc_valid_i      (enc_valid),
      .enc_ready_o      (enc_ready),
      .enc_i            (enc),
      .squash_valid_i   (squash_valid),
      .squash_i         (squash),
      .slot_dead_o      (slot_dead),
      .mlp_req_valid_o  (mlp_req_valid),
      .mlp_req_ready_i  (mlp_req_ready_i),
      .mlp_req_tag_o    (mlp_req_tag),
      .mlp_req_feat_o   (),
      .mlp_req_head_o   (mlp_req_head),
      .mlp_rsp_valid_i  (mlp_rsp_valid_i),
      .mlp_rsp_tag_i    (mlp_rsp_tag_i),
      .mlp_rsp_data_i   (mlp_rsp_data_i),
      .seg_count_valid_i(seg_count_valid),
      .seg_count_i      (seg_count),
      .seg_done_valid_o (seg_done_valid),
      .seg_done_slot_o  (seg_done_slot),
      .pick_valid_o     (pick_valid),
      .pick_ready_i     (pick_ready),
      .pick_o           (pick),
      .rb_rd_valid_i    (rb_rd_valid),
      .rb_rd_tag_i      (rb_tag_i),
      .rb_rd_entry_o    (rb_entry),
      .handback_valid_i (handback_valid),
      .handback_i       (handback),
      .tag_error_o      (),
      .idle_o           (),
      .perf_issue_o     (),
      .perf_issue_proposal_o(),
      .perf_stall_o     (),
      .perf_squashed_o  (),
      .perf_terminated_o(),
      .perf_term_last_o ()
  );

  // the compositor as its proof leaves it: a picked slot is held until one hand-back,
  // which composites a run of valid entries from the picked index and terminates only
  // after a composite
  logic [NumSlots-1:0]             held_q;
  logic [NumSlots-1:0][  CntW-1:0] start_q;
  logic [NumSlots-1:0][SegMax-1:0] valid_last_q;
  logic [NumSlots-1:0][SegMax-1:0] slot_valid;
  logic                            pick_take;
  logic [  SegMax-1:0]             back_range;
  logic [     CNT_W:0]             back_next;

  assign pick_ready = pick_ready_i;
  assign pick_take  = pick_valid && pick_ready;
  assign back_next  = (CNT_W + 1)'(start_q[SlotW'(back_slot_i)]) + (CNT_W + 1)'(back_count_i);

  for (genvar s = 0; s < NumSlots; s++) begin : g_valid
    assign slot_valid[s] = u_tagmgr.slot_valid[s];
  end

  always_comb begin
    for (int i = 0; i < SegMax; i++) begin
      back_range[i] = 32'(i) >= 32'(start_q[SlotW'(back_slot_i)]) && 32'(i) < 32'(back_next);
    end
  end

  assign handback_valid = back_valid_i && 32'(back_slot_i) < NumSlots && held_q[SlotW'(back_slot_i)]
      && 32'(back_next) <= SegMax && (back_range & ~slot_valid[SlotW'(back_slot_i)]) == '0
      && (!back_terminate_i || back_count_i != '0);

  // slot groups as the compositor registers them, zero without a hand-back
  always_comb begin
    handback            = '0;
    handback.slot       = back_slot_i;
    handback.next_idx   = CNT_W'(back_next);
    handback.composited = back_count_i;
    handback.terminate  = back_terminate_i;
    for (int j = 0; j < HB_HIGH_N; j++) begin
      handback.hot_high[j] = handback_valid && 32'(back_slot_i) / HB_LOW_N == j;
    end
    for (int j = 0; j < HB_LOW_N; j++) begin
      handback.hot_low[j] = handback_valid && 32'(back_slot_i) % HB_LOW_N == j;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q       <= '0;
      start_q      <= '0;
      valid_last_q <= '0;
    end else begin
      valid_last_q <= slot_valid;
      if (handback_valid) begin
        held_q[SlotW'(back_slot_i)] <= 1'b0;
      end
      if (pick_take) begin
        held_q[SlotW'(pick.slot)]  <= 1'b1;
        start_q[SlotW'(pick.slot)] <= CntW'(pick.idx);
      end
    end
  end

  // what the compositor's proof assumes of the tag manager
  pick_unheld :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pick_take || !held_q[SlotW'(pick.slot)]);
  pick_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pick_valid || 32'(pick.idx) <= SegMax);
  for (genvar s = 0; s < NumSlots; s++) begin : g_held
    held_valid_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !held_q[s] || (valid_last_q[s] & ~slot_valid[s]) == '0);
  end

  `include "ftb_formal_reset.svh"

  // segments in flight, one a slot, opened on a free slot and freed at its done strobe
  logic [NumSlots-1:0]             seg_open_q;
  logic [NumSlots-1:0][  CntW-1:0] seg_n_q;
  logic [NumSlots-1:0]             seg_known_q;
  logic [NumSlots-1:0][SegMax-1:0] sent_q;
  logic [NumSlots-1:0][SegMax-1:0] settled_q;
  logic [NumSlots-1:0][SegMax-1:0] at_mlp_q;
  logic [NumSlots-1:0][SegMax-1:0] returned_q;
  logic [NumSlots-1:0][  CntW-1:0] next_q;

  logic                            open_take;
  logic                            sample_load;
  logic                            token_take;
  logic                            count_take;
  logic                            rsp_take;
  logic                            issue;
  logic                            hold_valid_q;
  tag_t                            hold_tag_q;
  logic [   FIX_W-1:0]             hold_t_q;
  logic                            hold_head_q;
  logic [NumSlots-1:0][SegMax-1:0] head_q;

  function automatic logic sample_free(logic [NumSlots-1:0] open, logic [NumSlots-1:0][CntW-1:0] n,
                                       logic [NumSlots-1:0][SegMax-1:0] sent, tag_t tag);
    return 32'(tag.slot) < NumSlots && 32'(tag.idx) < SegMax && open[SlotW'(tag.slot)]
        && 32'(tag.idx) < 32'(n[SlotW'(tag.slot)]) && !sent[SlotW'(tag.slot)][IdxW'(tag.idx)];
  endfunction

  // the source holds a sample until the tag manager takes it, and a token is sent
  // only for a slot whose dead flag is seen, as at the encoder input
  assign open_take = open_valid_i && 32'(open_slot_i) < NumSlots && !seg_open_q[SlotW'(open_slot_i)]
      && 32'(open_count_i) <= SegMax;
  assign sample_load = (!hold_valid_q || enc_ready) && sample_valid_i && sample_free(
      seg_open_q, seg_n_q, sent_q, sample_tag_i
  );
  assign token_take = token_valid_i && sample_free(
      seg_open_q, seg_n_q, sent_q, token_tag_i
  ) && slot_dead[SlotW'(token_tag_i.slot)] && !(sample_load && token_tag_i == sample_tag_i);
  assign count_take = count_valid_i && 32'(count_slot_i) < NumSlots
      && seg_open_q[SlotW'(count_slot_i)] && !seg_known_q[SlotW'(count_slot_i)];

  always_comb begin
    enc       = '0;
    enc.tag   = hold_tag_q;
    enc.t     = hold_t_q;
    enc.head  = hold_head_q;
    enc_valid = hold_valid_q;
  end

  assign squash_valid    = token_take;
  assign squash          = token_tag_i;
  assign seg_count_valid = count_take;
  always_comb begin
    seg_count       = '0;
    seg_count.slot  = count_slot_i;
    seg_count.count = seg_n_q[SlotW'(count_slot_i)];
  end

  // the MLP answers only tags it holds, in any order and after any delay
  tag_t issue_tag;

  assign issue     = mlp_req_valid && mlp_req_ready_i;
  assign issue_tag = tag_t'(mlp_req_tag);
  assign rsp_take  = mlp_rsp_valid_i;

  always_comb begin
    if (mlp_rsp_valid_i) begin
      assume (32'(mlp_rsp_tag_i.slot) < NumSlots && 32'(mlp_rsp_tag_i.idx) < SegMax);
      assume (at_mlp_q[SlotW'(mlp_rsp_tag_i.slot)][IdxW'(mlp_rsp_tag_i.idx)]);
    end
  end

  // samples composited by a hand-back: the indices from its start to its next index
  logic [SegMax-1:0] handback_range;
  logic [CntW-1:0] handback_start;
  logic [NumSlots-1:0][SegMax-1:0] dropped;

  assign handback_start = CntW'(handback.next_idx) - CntW'(handback.composited);

  always_comb begin
    for (int i = 0; i < SegMax; i++) begin
      handback_range[i] = 32'(i) >= 32'(handback_start) && 32'(i) < 32'(handback.next_idx);
    end
  end

  for (genvar s = 0; s < NumSlots; s++) begin : g_drop
    assign dropped[s] = u_tagmgr.g_slot[s].u_slot.drop;
  end

  // a token, a hand-back and drops can settle samples of one slot in the same cycle
  logic [NumSlots-1:0][SegMax-1:0] settle;

  logic [NumSlots-1:0][SegMax-1:0] token_mask;
  logic [NumSlots-1:0][SegMax-1:0] handback_mask;

  always_comb begin
    token_mask    = '0;
    handback_mask = '0;
    if (token_take) begin
      token_mask[SlotW'(token_tag_i.slot)][IdxW'(token_tag_i.idx)] = 1'b1;
    end
    if (handback_valid) begin
      handback_mask[SlotW'(handback.slot)] = handback_range;
    end
    settle = dropped | token_mask | handback_mask;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
      hold_tag_q   <= '0;
      hold_t_q     <= '0;
      hold_head_q  <= 1'b0;
      seg_open_q   <= '0;
      seg_n_q      <= '0;
      seg_known_q  <= '0;
      sent_q       <= '0;
      settled_q    <= '0;
      at_mlp_q     <= '0;
      returned_q   <= '0;
      next_q       <= '0;
    end else begin
      if (sample_load) begin
        hold_valid_q                                               <= 1'b1;
        hold_tag_q                                                 <= sample_tag_i;
        hold_t_q                                                   <= sample_t_i;
        hold_head_q                                                <= sample_head_i;
        sent_q[SlotW'(sample_tag_i.slot)][IdxW'(sample_tag_i.idx)] <= 1'b1;
      end else if (enc_ready) begin
        hold_valid_q <= 1'b0;
      end
      if (token_take) begin
        sent_q[SlotW'(token_tag_i.slot)][IdxW'(token_tag_i.idx)] <= 1'b1;
      end
      if (count_take) begin
        seg_known_q[SlotW'(count_slot_i)] <= 1'b1;
      end
      if (issue) begin
        at_mlp_q[SlotW'(issue_tag.slot)][IdxW'(issue_tag.idx)] <= 1'b1;
      end
      if (rsp_take) begin
        at_mlp_q[SlotW'(mlp_rsp_tag_i.slot)][IdxW'(mlp_rsp_tag_i.idx)]   <= 1'b0;
        returned_q[SlotW'(mlp_rsp_tag_i.slot)][IdxW'(mlp_rsp_tag_i.idx)] <= 1'b1;
      end
      settled_q <= settled_q | settle;
      if (handback_valid) begin
        next_q[SlotW'(handback.slot)] <= CntW'(handback.next_idx);
      end
      if (seg_done_valid) begin
        seg_open_q[SlotW'(seg_done_slot)]  <= 1'b0;
        seg_known_q[SlotW'(seg_done_slot)] <= 1'b0;
        sent_q[SlotW'(seg_done_slot)]      <= '0;
        settled_q[SlotW'(seg_done_slot)]   <= '0;
        returned_q[SlotW'(seg_done_slot)]  <= '0;
        next_q[SlotW'(seg_done_slot)]      <= '0;
      end
      if (open_take) begin
        seg_open_q[SlotW'(open_slot_i)] <= 1'b1;
        seg_n_q[SlotW'(open_slot_i)]    <= CntW'(open_count_i);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (sample_load) begin
      head_q[SlotW'(sample_tag_i.slot)][IdxW'(sample_tag_i.idx)] <= sample_head_i;
    end
  end

  // every issued sample is composited or squashed exactly once
  composite_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !handback_valid || (settled_q[SlotW'(handback.slot)] & handback_range) == '0);
  composite_returned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !handback_valid || (handback_range & ~returned_q[SlotW'(handback.slot)]) == '0);

  for (genvar s = 0; s < NumSlots; s++) begin : g_slot
    drop_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (settled_q[s] & dropped[s]) == '0);
    settle_disjoint :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ((dropped[s] | token_mask[s]) & handback_mask[s]) == '0 && (dropped[s] & token_mask[s]) == '0);
    drop_sent :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (dropped[s] & ~sent_q[s]) == '0);
    done_settled :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(seg_done_valid && 32'(seg_done_slot) == s) || (seg_known_q[s]
        && (sent_q[s] & ~settled_q[s]) == '0 && 32'($countones(
        sent_q[s]
    )) == 32'(seg_n_q[s])));
    // no slot is reallocated while a tag for it is outstanding
    done_nothing_out :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(seg_done_valid && 32'(seg_done_slot) == s) || (at_mlp_q[s] == '0
        && !(hold_valid_q && 32'(hold_tag_q.slot) == s)));
  end

  // each ray's samples are composited in increasing t, which the marcher gives in
  // increasing index, so every hand-back continues from the previous one
  composite_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !handback_valid || handback_start == next_q[SlotW'(handback.slot)]);
  handback_of_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !handback_valid || seg_open_q[SlotW'(handback.slot)]);

  // what the ray table's proof assumes of the tag manager
  logic [NumSlots-1:0] terminated_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      terminated_q <= '0;
    end else begin
      if (handback_valid && handback.terminate) begin
        terminated_q[SlotW'(handback.slot)] <= 1'b1;
      end
      if (seg_done_valid) begin
        terminated_q[SlotW'(seg_done_slot)] <= 1'b0;
      end
    end
  end

  done_unheld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(seg_done_valid && (held_q[SlotW'(seg_done_slot)]
      || (pick_take && pick.slot == seg_done_slot))));
  pick_of_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !pick_take || seg_open_q[SlotW'(pick.slot)]);
  pick_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !pick_take || !terminated_q[SlotW'(pick.slot)]);


  // slot state as the induction sees it
  // a slot waits for its pick in exactly one place (its wake flag, the wake drain, the
  // ready queue or the pick buffer), and an accounted slot waits for its done strobe in
  // its done flag or the done drain
  localparam int unsigned QueuePtrW = $clog2(NumSlots);

  logic     [NumSlots-1:0]             slot_held;
  logic     [NumSlots-1:0]             slot_queued;
  logic     [NumSlots-1:0]             slot_wake;
  logic     [NumSlots-1:0]             slot_done;
  logic     [NumSlots-1:0]             slot_known;
  logic     [NumSlots-1:0][  CntW-1:0] slot_count;
  logic     [NumSlots-1:0][  CntW-1:0] slot_next;
  logic     [NumSlots-1:0][  CntW-1:0] slot_next_now;
  logic     [NumSlots-1:0][  CntW-1:0] slot_squashed;
  logic     [NumSlots-1:0][SegMax-1:0] slot_reserved;
  logic     [NumSlots-1:0][SegMax-1:0] slot_upper;
  logic     [NumSlots-1:0][SegMax-1:0] count_mask;
  logic     [NumSlots-1:0][SegMax-1:0] rsp_pending;
  logic     [NumSlots-1:0][SegMax-1:0] in_flight;
  logic     [NumSlots-1:0][      31:0] queue_places;
  logic     [NumSlots-1:0][      31:0] done_places;
  logic     [NumSlots-1:0][      31:0] settled_total;
  logic     [NumSlots-1:0][      31:0] sent_total;
  logic     [NumSlots-1:0]             done_phase;
  logic     [NumSlots-1:0]             slot_idle;
  logic     [         3:0]             flight_valid;
  tag_t     [         3:0]             flight_tag;
  logic     [         3:0]             flight_ok;
  logic                                pick_buffer_ok;
  enc_out_t                            enc_out_entry;
  enc_out_t                            enc_skid_entry;
  pick_t                               pick_out_entry;
  pick_t                               pick_skid_entry;

  assign enc_out_entry   = enc_out_t'(u_tagmgr.u_enc_slice.out_q);
  assign enc_skid_entry  = enc_out_t'(u_tagmgr.u_enc_slice.skid_q);
  assign pick_out_entry  = pick_t'(u_tagmgr.u_pick_slice.out_q);
  assign pick_skid_entry = pick_t'(u_tagmgr.u_pick_slice.skid_q);

  for (genvar s = 0; s < NumSlots; s++) begin : g_slot_state
    assign slot_held[s]     = u_tagmgr.g_slot[s].u_slot.held_q;
    assign slot_queued[s]   = u_tagmgr.g_slot[s].u_slot.queued_q;
    assign slot_wake[s]     = u_tagmgr.g_slot[s].u_slot.wake_q;
    assign slot_done[s]     = u_tagmgr.g_slot[s].u_slot.done_q;
    assign slot_known[s]    = u_tagmgr.g_slot[s].u_slot.known_q;
    assign slot_count[s]    = u_tagmgr.g_slot[s].u_slot.count_q;
    assign slot_next[s]     = u_tagmgr.g_slot[s].u_slot.next_q;
    assign slot_squashed[s] = u_tagmgr.g_slot[s].u_slot.squashed_q;
    assign slot_reserved[s] = u_tagmgr.g_slot[s].u_slot.reserved_q;
    assign slot_next_now[s] = u_tagmgr.handback_hit[s] ? u_tagmgr.handback_next_q : slot_next[s];
  end

  // samples on their way from the source to the MLP
  assign flight_valid[0] = hold_valid_q;
  assign flight_tag[0]   = hold_tag_q;
  assign flight_valid[1] = u_tagmgr.u_enc_slice.out_valid_q;
  assign flight_tag[1]   = enc_out_entry.tag;
  assign flight_valid[2] = u_tagmgr.u_enc_slice.skid_valid_q;
  assign flight_tag[2]   = enc_skid_entry.tag;
  assign flight_valid[3] = u_tagmgr.req_valid_q;
  assign flight_tag[3]   = u_tagmgr.req_tag_q;

  always_comb begin
    logic [QueuePtrW-1:0] position;

    in_flight = '0;
    for (int k = 0; k < 4; k++) begin
      flight_ok[k] = 1'b1;
      if (flight_valid[k]) begin
        flight_ok[k] = 32'(flight_tag[k].slot) < NumSlots && 32'(flight_tag[k].idx) < SegMax
            && sent_q[SlotW'(flight_tag[k].slot)][IdxW'(flight_tag[k].idx)]
            && !settled_q[SlotW'(flight_tag[k].slot)][IdxW'(flight_tag[k].idx)]
            && !at_mlp_q[SlotW'(flight_tag[k].slot)][IdxW'(flight_tag[k].idx)]
            && !in_flight[SlotW'(flight_tag[k].slot)][IdxW'(flight_tag[k].idx)];
        in_flight[SlotW'(flight_tag[k].slot)][IdxW'(flight_tag[k].idx)] = 1'b1;
      end
    end

    rsp_pending = '0;
    if (u_tagmgr.rsp_valid_q) begin
      rsp_pending[SlotW'(u_tagmgr.rsp_tag.slot)][IdxW'(u_tagmgr.rsp_tag.idx)] = 1'b1;
    end

    for (int s = 0; s < NumSlots; s++) begin
      for (int i = 0; i < SegMax; i++) begin
        slot_upper[s][i] = 32'(i) >= 32'(slot_next_now[s]);
        count_mask[s][i] = 32'(i) < 32'(seg_n_q[s]);
      end
      settled_total[s] = 32'($countones(settled_q[s]));
      sent_total[s]    = 32'($countones(sent_q[s]));
      queue_places[s]  = 32'(slot_wake[s]);
      done_places[s]   = 32'(slot_done[s]);
    end

    // wake and done drains, two held slots and an output register each
    for (int h = 0; h < 2; h++) begin
      logic wake_hold;
      logic done_hold;
      logic [SlotW-1:0] wake_slot;
      logic [SlotW-1:0] done_slot;
      wake_hold = 32'(u_tagmgr.u_wake_drain.hold_count_q[0]) > h;
      done_hold = 32'(u_tagmgr.u_done_drain.hold_count_q[0]) > h;
      wake_slot = u_tagmgr.u_wake_drain.hold_index_q[0][u_tagmgr.u_wake_drain.hold_head_q[0]^1'(h)];
      done_slot = u_tagmgr.u_done_drain.hold_index_q[0][u_tagmgr.u_done_drain.hold_head_q[0]^1'(h)];
      if (wake_hold) begin
        queue_places[wake_slot] += 1;
      end
      if (done_hold) begin
        done_places[done_slot] += 1;
      end
    end
    if (u_tagmgr.u_wake_drain.out_valid_q) begin
      queue_places[u_tagmgr.u_wake_drain.out_slot_q] += 1;
    end
    if (u_tagmgr.u_done_drain.out_valid_q) begin
      done_places[u_tagmgr.u_done_drain.out_slot_q] += 1;
    end

    // ready queue and pick buffer
    for (int j = 0; j < NumSlots; j++) begin
      position = QueuePtrW'(u_tagmgr.u_ready_queue.g_flops.rd_ptr_q + QueuePtrW'(j));
      if (j < 32'(u_tagmgr.u_ready_queue.g_flops.count_q)) begin
        queue_places[u_tagmgr.u_ready_queue.g_flops.mem_q[position]] += 1;
      end
    end
    pick_buffer_ok = 1'b1;
    if (u_tagmgr.u_pick_slice.out_valid_q) begin
      queue_places[SlotW'(pick_out_entry.slot)] += 1;
      pick_buffer_ok &= 32'(pick_out_entry.slot) < NumSlots
          && pick_out_entry.idx == CNT_W'(slot_next[SlotW'(pick_out_entry.slot)]);
    end
    if (u_tagmgr.u_pick_slice.skid_valid_q) begin
      queue_places[SlotW'(pick_skid_entry.slot)] += 1;
      pick_buffer_ok &= 32'(pick_skid_entry.slot) < NumSlots
          && pick_skid_entry.idx == CNT_W'(slot_next[SlotW'(pick_skid_entry.slot)]);
    end

    for (int s = 0; s < NumSlots; s++) begin
      done_phase[s] = done_places[s] != 0;
      slot_idle[s]  = !slot_held[s] && !slot_queued[s] && !slot_dead[s] && !slot_known[s]
          && slot_next[s] == '0 && slot_squashed[s] == '0 && slot_reserved[s] == '0
          && u_tagmgr.slot_valid[s] == '0 && queue_places[s] == 0
          && !u_tagmgr.handback_hit[s];
    end
  end

  // helpers for the induction
  quiet_nothing_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_tagmgr.quiet_q || (at_mlp_q == '0 && !u_tagmgr.req_valid_q && !u_tagmgr.rsp_valid_q));
  ready_queue_pointers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_tagmgr.u_ready_queue.g_flops.wr_ptr_q == QueuePtrW'(u_tagmgr.u_ready_queue.g_flops.rd_ptr_q
      + QueuePtrW'(u_tagmgr.u_ready_queue.g_flops.count_q))
      && 32'(u_tagmgr.u_ready_queue.g_flops.count_q) <= NumSlots);
  drain_bounds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_tagmgr.u_wake_drain.hold_count_q[0] <= 2'd2 && u_tagmgr.u_done_drain.hold_count_q[0] <= 2'd2);
  pick_buffer_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_buffer_ok);
  response_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_tagmgr.rsp_valid_q || (32'(u_tagmgr.rsp_tag.slot) < NumSlots
      && 32'(u_tagmgr.rsp_tag.idx) < SegMax
      && u_tagmgr.rsp_hit == NumSlots'(1) << u_tagmgr.rsp_tag.slot));
  response_none :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_tagmgr.rsp_valid_q || u_tagmgr.rsp_hit == '0);
  handback_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_tagmgr.handback_hit == '0 || (u_tagmgr.handback_valid_q && $countones(
      u_tagmgr.handback_hit
  ) == 1 && 32'(u_tagmgr.handback_next_q) <= SegMax));
  for (genvar k = 0; k < 4; k++) begin : g_flight
    flight_unsettled :
    assert property (@(posedge clk_i) disable iff (!rst_ni) flight_ok[k]);
  end

  for (genvar s = 0; s < NumSlots; s++) begin : g_slot_helper
    slot_held_match :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        slot_held[s] == (held_q[s] || u_tagmgr.handback_hit[s]) && !(held_q[s] && u_tagmgr.handback_hit[s]));
    slot_queued_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        queue_places[s] == 32'(slot_queued[s]) && !(slot_queued[s] && slot_held[s]));
    slot_queued_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !slot_queued[s] || (32'(slot_next[s]) < SegMax && u_tagmgr.slot_valid[s][IdxW'(slot_next[s])]));
    slot_dead_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !slot_dead[s] || (!slot_held[s] && !slot_queued[s]));
    slot_next_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(slot_next[s]) <= SegMax);
    slot_start_match :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !held_q[s] || start_q[s] == slot_next[s]);
    slot_reserved_match :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        slot_reserved[s] == (at_mlp_q[s] | rsp_pending[s]) && (at_mlp_q[s] & rsp_pending[s]) == '0);
    slot_out_unsettled :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ((at_mlp_q[s] | rsp_pending[s] | in_flight[s]) & (settled_q[s] | ~sent_q[s])) == '0);
    slot_valid_seen :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (u_tagmgr.slot_valid[s] & ~(sent_q[s] & returned_q[s])) == '0
        && (u_tagmgr.slot_valid[s] & (at_mlp_q[s] | rsp_pending[s] | in_flight[s])) == '0);
    slot_valid_unsettled :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (u_tagmgr.slot_valid[s] & slot_upper[s] & settled_q[s]) == '0);
    slot_settled_sent :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (settled_q[s] & ~sent_q[s]) == '0);
    slot_sent_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(seg_n_q[s]) <= SegMax && (sent_q[s] & ~count_mask[s]) == '0
        && (seg_open_q[s] || sent_q[s] == '0));
    slot_next_match :
    assert property (@(posedge clk_i) disable iff (!rst_ni) done_phase[s] || next_q[s] == slot_next_now[s]);
    slot_composited_prefix :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        done_phase[s] || ((~settled_q[s] & ~slot_upper[s]) == '0
        && (slot_dead[s] || (settled_q[s] & slot_upper[s]) == '0)));
    slot_settled_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        done_phase[s] || settled_total[s] == 32'(slot_next_now[s]) + 32'(slot_squashed[s]));
    slot_known_match :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        done_phase[s] || (slot_known[s] == seg_known_q[s] && (!slot_known[s] || slot_count[s] == seg_n_q[s])));
    slot_done_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni) done_places[s] <= 1);
    slot_done_settled :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !done_phase[s] || (slot_idle[s] && seg_open_q[s] && seg_known_q[s] && !held_q[s]
        && sent_q[s] == settled_q[s] && sent_total[s] == 32'(seg_n_q[s])
        && at_mlp_q[s] == '0 && in_flight[s] == '0 && rsp_pending[s] == '0));
    slot_terminated :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !terminated_q[s] || (seg_open_q[s] && (slot_dead[s] || done_phase[s]
        || (u_tagmgr.handback_hit[s] && u_tagmgr.handback_terminate_q))));
    slot_closed_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        seg_open_q[s] || (slot_idle[s] && !done_phase[s] && !held_q[s] && !seg_known_q[s]
        && settled_q[s] == '0 && at_mlp_q[s] == '0 && in_flight[s] == '0 && rsp_pending[s] == '0
        && next_q[s] == '0));
  end

  // the head bit stays with its sample, on the request, in the return sideband and back out
  // of it; the reads are free, and a read of an issued tag is checked two cycles on
  localparam int unsigned SideHead = 2 * FIX_W;
  localparam int unsigned SideW = 2 * FIX_W + 1;

  logic [           3:0]            flight_head;
  logic [  NumSlots-1:0][SegMax-1:0][SideW-1:0] side_word;
  logic [           1:0]            rb_checked_q;
  logic [           1:0]            rb_head_q;
  logic                             rb_issued;

  assign flight_head[0] = hold_head_q;
  assign flight_head[1] = enc_out_entry.head;
  assign flight_head[2] = enc_skid_entry.head;
  assign flight_head[3] = u_tagmgr.req_head_q;

  for (genvar s = 0; s < NumSlots; s++) begin : g_side_word
    for (genvar i = 0; i < SegMax; i++) begin : g_index
      assign side_word[s][i] = u_tagmgr.g_side_bank[0].u_side_ram.g_array.mem[s*(2**IdxW)+i];
    end
  end

  assign rb_rd_valid = rb_valid_i && 32'(rb_tag_i.slot) < NumSlots && 32'(rb_tag_i.idx) < SegMax;
  assign rb_issued = at_mlp_q[SlotW'(rb_tag_i.slot)][IdxW'(rb_tag_i.idx)]
      || returned_q[SlotW'(rb_tag_i.slot)][IdxW'(rb_tag_i.idx)];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rb_checked_q <= '0;
      rb_head_q    <= '0;
    end else begin
      rb_checked_q <= {rb_checked_q[0], rb_rd_valid && rb_issued};
      rb_head_q    <= {rb_head_q[0], head_q[SlotW'(rb_tag_i.slot)][IdxW'(rb_tag_i.idx)]};
    end
  end

  head_at_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !issue || mlp_req_head == head_q[SlotW'(issue_tag.slot)][IdxW'(issue_tag.idx)]);
  head_returned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !rb_checked_q[1] || rb_entry.head == rb_head_q[1]);
  for (genvar k = 0; k < 4; k++) begin : g_flight_head
    flight_head_match :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !flight_valid[k] || flight_head[k] == head_q[SlotW'(flight_tag[k].slot)][IdxW'(flight_tag[k].idx)]);
  end
  side_write_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_tagmgr.req_valid_q || u_tagmgr.side_wdata_q[0][SideHead] == u_tagmgr.req_head_q);
  for (genvar s = 0; s < NumSlots; s++) begin : g_side_head
    for (genvar i = 0; i < SegMax; i++) begin : g_index
      side_head_stored :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(at_mlp_q[s][i] || returned_q[s][i]) || side_word[s][i][SideHead] == head_q[s][i]);
    end
    returned_sent :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (returned_q[s] & ~sent_q[s]) == '0);
  end
  reach_head_returned :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rb_checked_q[1] && rb_entry.head);

  // reachability of the cases above
  logic [NumSlots-1:0] any_drop;
  for (genvar s = 0; s < NumSlots; s++) begin : g_any_drop
    assign any_drop[s] = dropped[s] != '0;
  end

  reach_handback :
  cover property (@(posedge clk_i) disable iff (!rst_ni) handback_valid);
  reach_done :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      seg_done_valid && sent_q[SlotW'(seg_done_slot)] != '0);
  reach_full_segment :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      handback_valid && CntW'(handback.composited) == CntW'(SegMax));
  reach_terminate :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      handback_valid && handback.terminate && CntW'(handback.next_idx) == 1);
  reach_drop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |any_drop);

endmodule
