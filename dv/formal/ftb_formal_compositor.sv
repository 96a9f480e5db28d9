module ftb_formal_compositor
  import ftb_pkg::*;
#(
    parameter int unsigned NumSlots    = 8,
    parameter int unsigned SegMax      = 2,
    parameter int unsigned NumContexts = 4
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input frame_cfg_t                             cfg_i,
    input logic                                   pick_valid_i,
    input logic        [  SLOT_W-1:0]             pick_slot_i,
    input logic        [   CNT_W-1:0]             pick_idx_i,
    input logic        [NumSlots-1:0][SegMax-1:0] valid_set_i,
    input mlp_result_t                            result_i,
    input logic        [   FIX_W-1:0]             t_i,
    input logic        [   FIX_W-1:0]             delta_i,
    input acc_t                                   acc_rd_data_i
);

  localparam int unsigned SlotW = $clog2(NumSlots);
  localparam int unsigned IdxW = (SegMax > 1) ? $clog2(SegMax) : 1;
  localparam int unsigned CntW = $clog2(SegMax + 1);

  logic                   pick_valid_q;
  pick_t                  pick_q;
  logic                   pick_ready;
  logic                   rb_rd_valid;
  logic                   acc_rd_valid;
  logic      [SLOT_W-1:0] acc_rd_slot;
  tag_t                   rb_rd_tag;
  rb_entry_t              rb_rd_entry;
  logic                   acc_wr_valid;
  acc_wr_t                acc_wr;
  logic                   handback_valid;
  handback_t              handback;

  ftb_compositor #(
      .NumContexts(NumContexts),
      .SegMax     (SegMax)
  ) u_compositor (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg_i),
      .pick_valid_i     (pick_valid_q),
      .pick_ready_o     (pick_ready),
      .pick_i           (pick_q),
      .rb_rd_valid_o    (rb_rd_valid),
      .rb_rd_tag_o      (rb_rd_tag),
      .rb_rd_entry_i    (rb_rd_entry),
      .acc_rd_valid_o   (acc_rd_valid),
      .acc_rd_slot_o    (acc_rd_slot),
      .acc_rd_data_i    (acc_rd_data_i),
      .acc_wr_valid_o   (acc_wr_valid),
      .acc_wr_o         (acc_wr),
      .handback_valid_o (handback_valid),
      .handback_o       (handback),
      .perf_composited_o()
  );

  `include "ftb_formal_reset.svh"

  // the tag manager as its proof leaves it: a slot is picked only while the compositor
  // does not hold it, and the valid entries of a held slot stay valid
  logic [NumSlots-1:0]             held_q;
  logic [NumSlots-1:0][  CntW-1:0] start_q;
  logic [NumSlots-1:0][  CntW-1:0] read_next_q;
  logic [NumSlots-1:0][SegMax-1:0] valid_q;
  logic                            pick_load;
  logic                            pick_take;
  logic [         1:0]             read_q;
  logic [         1:0]             read_valid_q;
  logic [         1:0]             read_after_q;
  logic                            next_valid;
  logic [  SegMax-1:0]             handback_range;
  logic [     CNT_W:0]             handback_start;

  assign pick_take = pick_valid_q && pick_ready;
  assign pick_load = (!pick_valid_q || pick_ready) && pick_valid_i && 32'(pick_slot_i) < NumSlots
      && 32'(pick_idx_i) <= SegMax && !held_q[SlotW'(pick_slot_i)]
      && !(pick_valid_q && pick_q.slot == pick_slot_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_q       <= '0;
      held_q       <= '0;
      start_q      <= '0;
      read_next_q  <= '0;
      valid_q      <= '0;
      read_q       <= '0;
      read_valid_q <= '0;
      read_after_q <= '0;
    end else begin
      if (pick_load) begin
        pick_valid_q <= 1'b1;
        pick_q.slot  <= pick_slot_i;
        pick_q.idx   <= pick_idx_i;
      end else if (pick_ready) begin
        pick_valid_q <= 1'b0;
      end
      for (int s = 0; s < NumSlots; s++) begin
        valid_q[s] <= held_q[s] ? (valid_q[s] | valid_set_i[s]) : valid_set_i[s];
      end
      if (handback_valid) begin
        held_q[SlotW'(handback.slot)] <= 1'b0;
      end
      if (pick_take) begin
        held_q[SlotW'(pick_q.slot)]      <= 1'b1;
        start_q[SlotW'(pick_q.slot)]     <= CntW'(pick_q.idx);
        read_next_q[SlotW'(pick_q.slot)] <= CntW'(pick_q.idx);
      end
      if (rb_rd_valid) begin
        read_next_q[SlotW'(rb_rd_tag.slot)] <= read_next_q[SlotW'(rb_rd_tag.slot)] + 1'b1;
      end
      read_q       <= {read_q[0], rb_rd_valid};
      read_valid_q <= {read_valid_q[0], valid_q[SlotW'(rb_rd_tag.slot)][IdxW'(rb_rd_tag.idx)]};
      read_after_q <= {read_after_q[0], next_valid};
    end
  end

  assign next_valid = 32'(rb_rd_tag.idx) + 1 < SegMax
      && valid_q[SlotW'(rb_rd_tag.slot)][IdxW'(32'(rb_rd_tag.idx) + 1)];

  // the entry as read, with its valid bits as at the read and any payload
  always_comb begin
    rb_rd_entry            = '0;
    rb_rd_entry.valid      = read_valid_q[1];
    rb_rd_entry.next_valid = read_after_q[1];
    rb_rd_entry.result     = result_i;
    rb_rd_entry.t          = t_i;
    rb_rd_entry.delta      = delta_i;
  end

  assign handback_start = (CNT_W + 1)'(handback.next_idx) - (CNT_W + 1)'(handback.composited);

  always_comb begin
    for (int i = 0; i < SegMax; i++) begin
      handback_range[i] = 32'(i) >= 32'(handback_start) && 32'(i) < 32'(handback.next_idx);
    end
  end

  // what the tag manager's proof assumes of the compositor
  handback_of_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !handback_valid || held_q[SlotW'(handback.slot)]);
  handback_from_pick :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !handback_valid || handback_start == (CNT_W + 1)'(start_q[SlotW'(handback.slot)]));
  handback_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !handback_valid || 32'(handback.next_idx) <= SegMax);
  handback_of_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !handback_valid || (handback_range & ~valid_q[SlotW'(handback.slot)]) == '0);
  terminate_after_composite :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !handback_valid || !handback.terminate || handback.composited != '0);

  // what the ray table's proof assumes of the compositor
  logic              picked_q;
  logic [SLOT_W-1:0] picked_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      picked_q      <= 1'b0;
      picked_slot_q <= '0;
    end else begin
      picked_q      <= pick_take;
      picked_slot_q <= pick_q.slot;
    end
  end

  acc_read_of_pick :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      acc_rd_valid == picked_q && (!picked_q || acc_rd_slot == picked_slot_q));
  acc_write_with_handback :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      acc_wr_valid == handback_valid && (!handback_valid || (acc_wr.slot == handback.slot
      && acc_wr.terminate == handback.terminate)));

  // the written slot's one-hot groups, which the proofs of the tag manager and the ray table
  // decode in place of the binary slot
  handback_high_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      handback.hot_high == (HB_HIGH_N'(handback_valid) << 32'(handback.slot) / HB_LOW_N));
  handback_low_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      handback.hot_low == (HB_LOW_N'(handback_valid) << 32'(handback.slot) % HB_LOW_N));
  for (genvar k = 0; k < NUM_LANES; k++) begin : g_write_groups
    write_high_group :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        acc_wr.hot_high[k] == (WR_HIGH_N'(acc_wr_valid && 32'(acc_wr.slot) % NUM_LANES == k)
        << 32'(acc_wr.slot) / NUM_LANES / WR_LOW_N));
    write_low_group :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        acc_wr.hot_low[k] == (WR_LOW_N'(acc_wr_valid && 32'(acc_wr.slot) % NUM_LANES == k)
        << 32'(acc_wr.slot) / NUM_LANES % WR_LOW_N));
  end

  // each slot's entries are read in increasing index from the pick
  read_of_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !rb_rd_valid || (32'(rb_rd_tag.slot) < NumSlots && held_q[SlotW'(rb_rd_tag.slot)]));
  read_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !rb_rd_valid || 32'(rb_rd_tag.idx) == 32'(read_next_q[SlotW'(rb_rd_tag.slot)]));

  // context state as the induction sees it
  // token stages run from the entry register through the side line to the accumulator
  // stage, and a sample is composited while its token sits in the loop's last stage. The
  // stage counts copy the compositor's side line, so a change there fails the helpers.
  localparam int unsigned CtxW = $clog2(NumContexts);
  localparam int unsigned SideStages = 10;
  localparam int unsigned TokenStages = SideStages + 4;
  localparam int unsigned CompositeStage = 9;
  localparam int unsigned IssueStages = 3;

  logic [TokenStages-1:0]             token_valid;
  logic [TokenStages-1:0][  CtxW-1:0] token_ctx;
  logic [TokenStages-1:0]             token_sample;
  logic [TokenStages-1:0]             token_handback;
  logic [IssueStages-1:0]             issue_valid;
  logic [IssueStages-1:0][  CtxW-1:0] issue_ctx;
  logic [IssueStages-1:0]             issue_read;
  logic [NumContexts-1:0]             ctx_busy;
  logic [NumContexts-1:0][SLOT_W-1:0] ctx_slot;
  logic [NumContexts-1:0][ CNT_W-1:0] ctx_start;
  logic [NumContexts-1:0][ CNT_W-1:0] ctx_read;
  logic [NumContexts-1:0][ CNT_W-1:0] ctx_count;
  logic [NumContexts-1:0][      31:0] ctx_issues;
  logic [NumContexts-1:0][      31:0] ctx_reads;
  logic [NumContexts-1:0][      31:0] ctx_samples;
  logic [NumContexts-1:0][      31:0] ctx_tokens;
  logic [NumContexts-1:0]             ctx_handback_ok;
  logic [NumContexts-1:0]             ctx_valid_prefix;
  logic [NumContexts-1:0]             ctx_slot_apart;
  logic                               handback_slot_free;

  assign token_valid[0]    = u_compositor.entry_token_q.valid;
  assign token_ctx[0]      = u_compositor.entry_token_q.ctx;
  assign token_sample[0]   = u_compositor.entry_token_q.sample;
  assign token_handback[0] = u_compositor.entry_token_q.handback;
  for (genvar i = 0; i < SideStages; i++) begin : g_side
    assign token_valid[i+1]    = u_compositor.side_q[i].token.valid;
    assign token_ctx[i+1]      = u_compositor.side_q[i].token.ctx;
    assign token_sample[i+1]   = u_compositor.side_q[i].token.sample;
    assign token_handback[i+1] = u_compositor.side_q[i].token.handback;
  end
  assign token_valid[SideStages+1]    = u_compositor.m1_token_q.valid;
  assign token_ctx[SideStages+1]      = u_compositor.m1_token_q.ctx;
  assign token_sample[SideStages+1]   = u_compositor.m1_token_q.sample;
  assign token_handback[SideStages+1] = u_compositor.m1_token_q.handback;
  assign token_valid[SideStages+2]    = u_compositor.m2_token_q.valid;
  assign token_ctx[SideStages+2]      = u_compositor.m2_token_q.ctx;
  assign token_sample[SideStages+2]   = u_compositor.m2_token_q.sample;
  assign token_handback[SideStages+2] = u_compositor.m2_token_q.handback;
  assign token_valid[SideStages+3]    = u_compositor.acc_token_q.valid;
  assign token_ctx[SideStages+3]      = u_compositor.acc_token_q.ctx;
  assign token_sample[SideStages+3]   = u_compositor.acc_token_q.sample;
  assign token_handback[SideStages+3] = u_compositor.acc_token_q.handback;

  assign issue_valid[0]               = u_compositor.issue_q.valid;
  assign issue_ctx[0]                 = u_compositor.issue_q.ctx;
  assign issue_read[0]                = u_compositor.issue_q.read;
  for (genvar i = 1; i < IssueStages; i++) begin : g_issue
    assign issue_valid[i] = u_compositor.issue_line_q[i-1].valid;
    assign issue_ctx[i]   = u_compositor.issue_line_q[i-1].ctx;
    assign issue_read[i]  = u_compositor.issue_line_q[i-1].read;
  end

  for (genvar c = 0; c < NumContexts; c++) begin : g_ctx_state
    assign ctx_busy[c]  = u_compositor.busy_q[c];
    assign ctx_slot[c]  = u_compositor.slot_q[c];
    assign ctx_start[c] = u_compositor.start_q[c];
    assign ctx_read[c]  = u_compositor.read_idx_q[c];
    assign ctx_count[c] = u_compositor.count_q[c];
  end

  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      ctx_issues[c]       = 0;
      ctx_reads[c]        = 0;
      ctx_samples[c]      = 0;
      ctx_tokens[c]       = 0;
      ctx_handback_ok[c]  = 1'b1;
      ctx_valid_prefix[c] = 1'b1;
      ctx_slot_apart[c]   = 1'b1;
      for (int i = 0; i < IssueStages; i++) begin
        if (issue_valid[i] && issue_ctx[i] == CtxW'(c)) begin
          ctx_issues[c] += 1;
          ctx_reads[c] += 32'(issue_read[i]);
        end
      end
      for (int i = 0; i < TokenStages; i++) begin
        if (token_valid[i] && token_ctx[i] == CtxW'(c)) begin
          ctx_tokens[c] += 1;
          if (i <= CompositeStage && token_sample[i]) begin
            ctx_samples[c] += 1;
          end
          // a hand-back token is the context's last, behind no other token and no read
          if (token_handback[i]) begin
            if (ctx_issues[c] != 0 || !u_compositor.stop_q[c]) begin
              ctx_handback_ok[c] = 1'b0;
            end
            for (int j = 0; j < i; j++) begin
              if (token_valid[j] && token_ctx[j] == CtxW'(c)) begin
                ctx_handback_ok[c] = 1'b0;
              end
            end
          end
        end
      end
      for (int i = 0; i < SegMax; i++) begin
        if (i >= 32'(ctx_start[c]) && i < 32'(ctx_start[c]) + 32'(ctx_count[c]) + ctx_samples[c]
            && !valid_q[SlotW'(ctx_slot[c])][i]) begin
          ctx_valid_prefix[c] = 1'b0;
        end
      end
      for (int d = 0; d < NumContexts; d++) begin
        if (d != c && ctx_busy[d] && ctx_slot[d] == ctx_slot[c]) begin
          ctx_slot_apart[c] = 1'b0;
        end
      end
    end
    handback_slot_free = 1'b1;
    for (int c = 0; c < NumContexts; c++) begin
      if (ctx_busy[c] && ctx_slot[c] == handback.slot) begin
        handback_slot_free = 1'b0;
      end
    end
  end

  // helpers for the induction
  for (genvar c = 0; c < NumContexts; c++) begin : g_ctx
    ctx_free_empty :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ctx_busy[c] || ctx_tokens[c] + ctx_issues[c] == 0);
    ctx_one_issue :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        u_compositor.wait_q[c] == (ctx_issues[c] != 0) && ctx_issues[c] <= 1);
    ctx_slot_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !ctx_busy[c] || (32'(ctx_slot[c]) < NumSlots && held_q[SlotW'(ctx_slot[c])]));
    ctx_slot_unique :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !ctx_busy[c] || ctx_slot_apart[c]);
    ctx_start_match :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !ctx_busy[c] || 32'(ctx_start[c]) == 32'(start_q[SlotW'(ctx_slot[c])]));
    ctx_read_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !ctx_busy[c] || (ctx_start[c] <= ctx_read[c] && 32'(ctx_read[c]) <= SegMax));
    ctx_read_next :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !ctx_busy[c] || 32'(read_next_q[SlotW'(ctx_slot[c])]) + 32'(issue_valid[0] && issue_read[0]
        && issue_ctx[0] == CtxW'(c)) == 32'(ctx_read[c]));
    ctx_count_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !ctx_busy[c] || 32'(ctx_start[c]) + 32'(ctx_count[c]) + ctx_samples[c] + ctx_reads[c]
        <= 32'(ctx_read[c]));
    ctx_count_exact :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !ctx_busy[c] || u_compositor.term_q[c] || u_compositor.stop_q[c]
        || 32'(ctx_start[c]) + 32'(ctx_count[c]) + ctx_samples[c] + ctx_reads[c] == 32'(ctx_read[c]));
    ctx_stop_no_read :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !ctx_busy[c] || !u_compositor.stop_q[c] || ctx_reads[c] == 0);
    ctx_valid_read :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !ctx_busy[c] || ctx_valid_prefix[c]);
    ctx_terminated_counted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !ctx_busy[c] || !u_compositor.term_q[c] || ctx_count[c] != '0);
    ctx_handback_last :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ctx_handback_ok[c]);
  end

  read_tag_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rb_rd_valid == (issue_valid[0] && issue_read[0]) && (!rb_rd_valid
      || (rb_rd_tag.slot == ctx_slot[issue_ctx[0]]
      && 32'(rb_rd_tag.idx) + 1 == 32'(ctx_read[issue_ctx[0]]))));
  for (genvar k = 0; k < 2; k++) begin : g_return
    return_line_match :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        read_q[k] == (issue_valid[k+1] && issue_read[k+1]));
    return_valid_match :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !read_q[k] || !read_valid_q[k] || valid_q[SlotW'(ctx_slot[issue_ctx[k+1]])]
        [IdxW'(32'(ctx_read[issue_ctx[k+1]]) - 1)]);
  end
  handback_slot_released :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !handback_valid || handback_slot_free);
  pick_waiting_unheld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !pick_valid_q || (32'(pick_q.slot) < NumSlots && !held_q[SlotW'(pick_q.slot)]
      && 32'(pick_q.idx) <= SegMax));

  // a proposal segment never terminates, so the hand-back that carries the pass never does
  proposal_no_terminate :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !acc_wr_valid || !acc_wr.acc.proposal || !acc_wr.terminate);
  for (genvar c = 0; c < NumContexts; c++) begin : g_pass
    logic load_read;
    logic load_early;
    logic load_late;

    // a record load is under way from the pick to the load, before any sample of the context
    // reaches the entry register
    assign load_read = u_compositor.acc_rd_valid_q && u_compositor.acc_rd_ctx_q == CtxW'(c);
    assign load_early = u_compositor.acc_line_q[0].valid && u_compositor.acc_line_q[0].ctx == CtxW'(c);
    assign load_late = u_compositor.acc_line_q[1].valid && u_compositor.acc_line_q[1].ctx == CtxW'(c);

    ctx_load_first :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(load_read || load_early || load_late) || (ctx_busy[c] && ctx_tokens[c] == 0
        && !u_compositor.term_q[c] && !(issue_valid[2] && issue_ctx[2] == CtxW'(c))
        && (!load_read || ctx_issues[c] == 0)
        && (!load_early || !(issue_valid[1] && issue_ctx[1] == CtxW'(c)))));
    ctx_proposal_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !ctx_busy[c] || !u_compositor.prop_q[c] || !u_compositor.term_q[c]);
  end

  reach_full_segment :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      handback_valid && 32'(handback.composited) == SegMax);
  reach_terminate :
  cover property (@(posedge clk_i) disable iff (!rst_ni) handback_valid && handback.terminate);
  reach_proposal_handback :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      handback_valid && acc_wr.acc.proposal && 32'(handback.composited) == SegMax);
  reach_last_lane :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      handback_valid && acc_wr.hot_high[NUM_LANES-1] != '0 && acc_wr.hot_low[NUM_LANES-1] != '0);
  reach_resume :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      handback_valid && handback_start == 1 && handback.composited == 1);

endmodule
