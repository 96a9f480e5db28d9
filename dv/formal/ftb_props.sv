`include "ftb_assert.svh"

module ftb_props
  import ftb_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_sync_n,
    input frame_cfg_t                 cfg,
    input logic                       march_sample_valid,
    input logic                       march_sample_ready,
    input sample_t                    march_sample,
    input logic                       squash_valid,
    input tag_t                       squash,
    input logic                       mlp_req_valid_o,
    input logic                       mlp_req_ready_i,
    input logic       [    TAG_W-1:0] mlp_req_tag_o,
    input logic                       mlp_req_head_o,
    input logic                       mlp_rsp_valid_i,
    input logic       [    TAG_W-1:0] mlp_rsp_tag_i,
    input logic                       seg_count_valid,
    input seg_count_t                 seg_count,
    input logic                       seg_done_valid,
    input logic       [   SLOT_W-1:0] seg_done_slot,
    input logic                       handback_valid,
    input handback_t                  handback,
    input logic       [NUM_LANES-1:0] march_req_valid,
    input logic       [NUM_LANES-1:0] march_req_ready,
    input march_req_t [NUM_LANES-1:0] march_req,
    input logic       [NUM_LANES-1:0] seg_end_valid,
    input logic       [NUM_LANES-1:0] seg_end_ready,
    input seg_end_t   [NUM_LANES-1:0] seg_end,
    input logic                       acc_rd_valid,
    input logic       [   SLOT_W-1:0] acc_rd_slot,
    input logic                       acc_wr_valid,
    input acc_wr_t                    acc_wr
);

  logic rst_ni;

  assign rst_ni = rst_sync_n;

  // per tag: sent by the marcher, settled by a composite or a squash, held by the MLP
  logic [NUM_SLOTS-1:0][SEG_MAX-1:0]            sent_q;
  logic [NUM_SLOTS-1:0][SEG_MAX-1:0]            settled_q;
  logic [NUM_SLOTS-1:0][SEG_MAX-1:0]            at_mlp_q;
  logic [NUM_SLOTS-1:0][SEG_MAX-1:0][FIX_W-1:0] t_q;
  logic [NUM_SLOTS-1:0][SEG_MAX-1:0]            head_q;
  logic [NUM_SLOTS-1:0][  CNT_W-1:0]            count_q;
  logic [NUM_SLOTS-1:0]                         known_q;
  logic [NUM_SLOTS-1:0][1:0][FIX_W-1:0]         last_t_q;
  logic [NUM_SLOTS-1:0][1:0]                    last_valid_q;

  logic                                         sample_take;
  tag_t                                         sample_tag;
  tag_t                                         issue_tag;
  tag_t                                         rsp_tag;
  logic [NUM_SLOTS-1:0][SEG_MAX-1:0]            dropped;
  logic [  SEG_MAX-1:0]                         handback_range;
  logic [    CNT_W-1:0]                         handback_start;
  logic [    CNT_W-1:0]                         handback_last;
  logic [    FIX_W-1:0]                         handback_first_t;
  logic [    FIX_W-1:0]                         handback_last_t;
  logic                                         handback_head;
  logic [NUM_LANES-1:0]                         first_take;
  logic [NUM_SLOTS-1:0][SEG_MAX-1:0]            settle;

  assign sample_take = march_sample_valid && march_sample_ready;
  assign sample_tag = '{slot: march_sample.slot, idx: march_sample.idx};
  assign issue_tag = tag_t'(mlp_req_tag_o);
  assign rsp_tag = tag_t'(mlp_rsp_tag_i);

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_drop
    assign dropped[s] = u_tagmgr.g_slot[s].u_slot.drop;
  end

  // hand-back range, the samples composited since the pick
  assign handback_start = handback.next_idx - handback.composited;
  assign handback_last = handback.next_idx - 1'b1;
  assign handback_first_t = t_q[handback.slot][IDX_W'(handback_start)];
  assign handback_last_t = t_q[handback.slot][IDX_W'(handback_last)];
  assign handback_head = head_q[handback.slot][IDX_W'(handback_start)];

  always_comb begin
    for (int i = 0; i < SEG_MAX; i++) begin
      handback_range[i] = 32'(i) >= 32'(handback_start) && 32'(i) < 32'(handback.next_idx);
    end
    for (int k = 0; k < NUM_LANES; k++) begin
      first_take[k] = march_req_valid[k] && march_req_ready[k] && march_req[k].first;
    end
  end

  // a token, a hand-back and drops can settle samples of one slot in the same cycle
  logic [NUM_SLOTS-1:0][SEG_MAX-1:0] token_mask;
  logic [NUM_SLOTS-1:0][SEG_MAX-1:0] handback_mask;

  always_comb begin
    token_mask    = '0;
    handback_mask = '0;
    if (squash_valid) begin
      token_mask[squash.slot][squash.idx] = 1'b1;
    end
    if (handback_valid) begin
      handback_mask[handback.slot] = handback_range;
    end
    settle = dropped | token_mask | handback_mask;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q       <= '0;
      settled_q    <= '0;
      at_mlp_q     <= '0;
      count_q      <= '0;
      known_q      <= '0;
      last_valid_q <= '0;
    end else begin
      if (sample_take) begin
        sent_q[sample_tag.slot][sample_tag.idx] <= 1'b1;
        t_q[sample_tag.slot][sample_tag.idx]    <= march_sample.t;
        head_q[sample_tag.slot][sample_tag.idx] <= march_sample.head;
      end
      if (mlp_req_valid_o && mlp_req_ready_i) begin
        at_mlp_q[issue_tag.slot][issue_tag.idx] <= 1'b1;
      end
      if (mlp_rsp_valid_i) begin
        at_mlp_q[rsp_tag.slot][rsp_tag.idx] <= 1'b0;
      end
      if (seg_count_valid) begin
        count_q[seg_count.slot] <= seg_count.count;
        known_q[seg_count.slot] <= 1'b1;
      end
      settled_q <= settled_q | settle;
      if (handback_valid) begin
        if (handback.composited != '0) begin
          last_t_q[handback.slot][handback_head]     <= handback_last_t;
          last_valid_q[handback.slot][handback_head] <= 1'b1;
        end
      end
      if (seg_done_valid) begin
        sent_q[seg_done_slot]    <= '0;
        settled_q[seg_done_slot] <= '0;
        known_q[seg_done_slot]   <= 1'b0;
      end
      for (int k = 0; k < NUM_LANES; k++) begin
        if (first_take[k]) begin
          last_valid_q[march_req[k].slot] <= '0;
        end
      end
    end
  end

  // every issued sample is composited or squashed exactly once
  `FTB_ASSERT(sample_once, sample_take |-> !sent_q[sample_tag.slot][sample_tag.idx])
  `FTB_ASSERT(
      squash_once,
      squash_valid |-> sent_q[squash.slot][squash.idx] && !settled_q[squash.slot][squash.idx])
  `FTB_ASSERT(
      composite_once,
      handback_valid |-> (handback_range & ~sent_q[handback.slot]) == '0 && (handback_range & settled_q[handback.slot]) == '0)
  `FTB_ASSERT(
      done_all_settled,
      seg_done_valid |-> known_q[seg_done_slot] && sent_q[seg_done_slot] == settled_q[seg_done_slot] && $countones
      (sent_q[seg_done_slot]) == 32'(count_q[seg_done_slot]))

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    `FTB_ASSERT(drop_once, (dropped[s] & (settled_q[s] | ~sent_q[s])) == '0)
    `FTB_ASSERT(settle_disjoint,
                ((dropped[s] | token_mask[s]) & handback_mask[s]) == '0
                                 && (dropped[s] & token_mask[s]) == '0)

    // no slot is reallocated while a tag for it is outstanding
    `FTB_ASSERT(done_nothing_out,
                seg_done_valid && seg_done_slot == SLOT_W'(s) |-> at_mlp_q[s] == '0)
    for (genvar k = 0; k < NUM_LANES; k++) begin : g_lane
      `FTB_ASSERT(admit_slot_clear,
                  first_take[k] && march_req[k].slot == SLOT_W'(s)
                  |-> sent_q[s] == '0 && at_mlp_q[s] == '0 && !known_q[s])
    end
  end

  // the head of a request is that of the sample that holds its tag
  `FTB_ASSERT(
      head_of_sample,
      mlp_req_valid_o && mlp_req_ready_i |-> mlp_req_head_o == head_q[issue_tag.slot][issue_tag.idx])

  // each ray's samples are composited in increasing t within each pass, and a hand-back holds
  // the samples of one pass
  `FTB_ASSERT(composite_from_next, handback_valid |-> handback_start <= handback.next_idx)
  `FTB_ASSERT(
      composite_after_last,
      handback_valid && handback.composited != '0 && last_valid_q[handback.slot][handback_head] |-> handback_first_t > last_t_q[handback.slot][handback_head])
  for (genvar i = 1; i < SEG_MAX; i++) begin : g_order
    `FTB_ASSERT(composite_increasing,
                handback_valid && handback_range[i] && handback_range[i-1]
                |-> t_q[handback.slot][i] > t_q[handback.slot][i-1])
    `FTB_ASSERT(composite_one_pass,
                handback_valid && handback_range[i] && handback_range[i-1]
                |-> head_q[handback.slot][i] == head_q[handback.slot][i-1])
  end

  // cycles since each brick's bin opened, counted while it stays open
  localparam int unsigned AgeW = $clog2(AGE_LIMIT + 2);

  logic [NUM_BRICKS-1:0][AgeW-1:0] age_q;

  for (genvar b = 0; b < NUM_BRICKS; b++) begin : g_brick
    logic brick_open;

    assign brick_open = u_binner.brick_q[b].open;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        age_q[b] <= '0;
      end else if (u_binner.open_new && u_binner.in_brick == BRICK_W'(b)) begin
        age_q[b] <= AgeW'(1);
      end else if (brick_open && 32'(age_q[b]) <= AGE_LIMIT) begin
        age_q[b] <= age_q[b] + 1'b1;
      end else if (!brick_open) begin
        age_q[b] <= '0;
      end
    end

    // every bin flushes within its age bound
    `FTB_ASSERT(bin_age, brick_open |-> 32'(age_q[b]) <= AGE_LIMIT)
  end

  // ray table slot life: admission to free, its segment at the marcher and the tag
  // manager, and the compositor's hold from accumulator read to write
  logic [NUM_SLOTS-1:0]             rt_alloc_q;
  logic [NUM_SLOTS-1:0]             rt_final_q;
  logic [NUM_SLOTS-1:0]             rt_asked_q;
  logic [NUM_SLOTS-1:0]             rt_term_q;
  logic [NUM_SLOTS-1:0]             rt_ended_q;
  logic [NUM_SLOTS-1:0]             rt_proposal_q;
  logic [NUM_SLOTS-1:0]             rt_marching_q;
  logic [NUM_SLOTS-1:0][ CNT_W-1:0] rt_len_q;
  logic [NUM_SLOTS-1:0]             rt_end_seen_q;
  logic [NUM_SLOTS-1:0][ CNT_W-1:0] rt_end_count_q;
  logic [NUM_SLOTS-1:0]             rt_open_q;
  logic [NUM_SLOTS-1:0]             rt_counted_q;
  logic [NUM_SLOTS-1:0]             rt_held_q;

  logic [NUM_LANES-1:0]             rt_req_take;
  logic [NUM_LANES-1:0]             rt_end_take;
  logic [NUM_LANES-1:0]             rt_admit_hit;
  logic [NUM_LANES-1:0][SLOT_W-1:0] rt_admit_slot;
  logic [NUM_LANES-1:0][SLOT_W-1:0] rt_free_slot;
  logic                             rt_fin_read;
  logic [   SLOT_W-1:0]             rt_fin_slot;

  for (genvar k = 0; k < NUM_LANES; k++) begin : g_rt_event
    assign rt_req_take[k]   = march_req_valid[k] && march_req_ready[k];
    assign rt_end_take[k]   = seg_end_valid[k] && seg_end_ready[k];
    assign rt_admit_hit[k]  = u_raytable.admit && u_raytable.ray_i[k].hit;
    assign rt_admit_slot[k] = SLOT_W'({u_raytable.alloc_index[k], LANE_W'(k)});
    assign rt_free_slot[k]  = SLOT_W'({u_raytable.free_index[k], LANE_W'(k)});
  end

  assign rt_fin_read = u_raytable.fin_issue;
  assign rt_fin_slot = u_raytable.fin_head;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rt_alloc_q     <= '0;
      rt_final_q     <= '0;
      rt_asked_q     <= '0;
      rt_term_q      <= '0;
      rt_ended_q     <= '0;
      rt_proposal_q  <= '0;
      rt_marching_q  <= '0;
      rt_len_q       <= '0;
      rt_end_seen_q  <= '0;
      rt_end_count_q <= '0;
      rt_open_q      <= '0;
      rt_counted_q   <= '0;
      rt_held_q      <= '0;
    end else begin
      for (int k = 0; k < NUM_LANES; k++) begin
        if (u_raytable.free_valid[k]) begin
          rt_alloc_q[rt_free_slot[k]] <= 1'b0;
        end
      end
      for (int k = 0; k < NUM_LANES; k++) begin
        if (rt_admit_hit[k]) begin
          rt_alloc_q[rt_admit_slot[k]] <= 1'b1;
          rt_final_q[rt_admit_slot[k]] <= 1'b0;
          rt_asked_q[rt_admit_slot[k]] <= 1'b0;
          rt_term_q[rt_admit_slot[k]]  <= 1'b0;
          rt_ended_q[rt_admit_slot[k]] <= 1'b0;
        end
      end
      if (rt_fin_read) begin
        rt_final_q[rt_fin_slot] <= 1'b1;
      end

      if (seg_done_valid) begin
        rt_open_q[seg_done_slot]    <= 1'b0;
        rt_counted_q[seg_done_slot] <= 1'b0;
      end
      for (int k = 0; k < NUM_LANES; k++) begin
        if (rt_req_take[k] && march_req[k].first) begin
          rt_proposal_q[march_req[k].slot] <= march_req[k].proposal;
        end
        if (rt_req_take[k]) begin
          rt_open_q[march_req[k].slot]     <= 1'b1;
          rt_marching_q[march_req[k].slot] <= 1'b1;
          rt_asked_q[march_req[k].slot]    <= 1'b1;
          rt_len_q[march_req[k].slot]      <= march_req[k].len;
        end
      end
      for (int k = 0; k < NUM_LANES; k++) begin
        if (rt_end_take[k]) begin
          rt_marching_q[seg_end[k].slot]  <= 1'b0;
          rt_end_seen_q[seg_end[k].slot]  <= 1'b1;
          rt_end_count_q[seg_end[k].slot] <= seg_end[k].count;
          // a main segment of a ray with proposals neither ends the ray nor reports its end
          if ((seg_end[k].ended || seg_end[k].count == '0)
              && !(rt_proposal_q[seg_end[k].slot] && !seg_end[k].proposal)) begin
            rt_ended_q[seg_end[k].slot] <= 1'b1;
          end
        end
      end
      if (seg_count_valid) begin
        rt_end_seen_q[seg_count.slot] <= 1'b0;
        rt_counted_q[seg_count.slot]  <= 1'b1;
      end

      if (acc_wr_valid) begin
        rt_held_q[acc_wr.slot] <= 1'b0;
        if (acc_wr.terminate) begin
          rt_term_q[acc_wr.slot] <= 1'b1;
        end
      end
      if (acc_rd_valid) begin
        rt_held_q[acc_rd_slot] <= 1'b1;
      end
    end
  end

  // what the ray table's proof assumes of the marcher, tag manager and compositor
  for (genvar k = 0; k < NUM_LANES; k++) begin : g_rt_marcher
    `FTB_ASSERT(end_of_request,
                rt_end_take[k] |-> seg_end[k].slot[LANE_W-1:0] == LANE_W'(k) && rt_marching_q[seg_end[k].slot] && seg_end[k].count <= rt_len_q[seg_end[k].slot])
  end
  `FTB_ASSERT(
      done_counted_unheld,
      seg_done_valid |-> rt_counted_q[seg_done_slot] && !rt_held_q[seg_done_slot] && !(acc_rd_valid && acc_rd_slot == seg_done_slot))
  `FTB_ASSERT(
      acc_read_live,
      acc_rd_valid |-> rt_open_q[acc_rd_slot] && !rt_held_q[acc_rd_slot] && !rt_term_q[acc_rd_slot])
  `FTB_ASSERT(acc_write_held, acc_wr_valid |-> rt_held_q[acc_wr.slot])

  // segment requests: one at a time a slot, only for a live ray, and the first one first
  for (genvar k = 0; k < NUM_LANES; k++) begin : g_rt_req
    `FTB_ASSERT(req_in_lane, rt_req_take[k] |-> march_req[k].slot[LANE_W-1:0] == LANE_W'(k))
    `FTB_ASSERT(
        req_closed,
        rt_req_take[k] |-> !rt_open_q[march_req[k].slot] && !rt_marching_q[march_req[k].slot])
    // the main segments of the last proposal segment follow the end of the ray
    `FTB_ASSERT(req_live,
                rt_req_take[k] |-> rt_alloc_q[march_req[k].slot] && !rt_final_q[march_req[k].slot] && !rt_term_q[march_req[k].slot] && (!rt_ended_q[march_req[k].slot] || (rt_proposal_q[march_req[k].slot] && !march_req[k].proposal)))
    `FTB_ASSERT(req_first, rt_req_take[k] |-> march_req[k].first == !rt_asked_q[march_req[k].slot])
    `FTB_ASSERT(req_first_pass,
                rt_req_take[k] && !march_req[k].first |-> !march_req[k].proposal || rt_proposal_q[march_req[k].slot])
    `FTB_ASSERT(req_main_first, rt_req_take[k] && march_req[k].proposal |-> !march_req[k].main_first)
    `FTB_ASSERT(req_first_of_frame,
                rt_req_take[k] && march_req[k].first |-> march_req[k].proposal == cfg.proposal)
    `FTB_ASSERT(req_length,
                rt_req_take[k] |-> march_req[k].len != '0 && 32'(march_req[k].len) <= SEG_MAX)
  end

  // counts: one a segment, after its end, as the marcher reported it
  `FTB_ASSERT(
      count_of_segment,
      seg_count_valid |-> rt_open_q[seg_count.slot] && rt_end_seen_q[seg_count.slot] && !rt_marching_q[seg_count.slot] && !rt_counted_q[seg_count.slot] && seg_count.count == rt_end_count_q[seg_count.slot])

  // allocation, finalize and free
  for (genvar k = 0; k < NUM_LANES; k++) begin : g_rt_life
    `FTB_ASSERT(admit_unallocated, rt_admit_hit[k] |-> !rt_alloc_q[rt_admit_slot[k]])
    `FTB_ASSERT(free_finalized,
                u_raytable.free_valid[k] |-> rt_alloc_q[rt_free_slot[k]] && (rt_final_q[rt_free_slot[k]] || (rt_fin_read && rt_fin_slot == rt_free_slot[k])))
    `FTB_ASSERT(free_settled,
                u_raytable.free_valid[k] |-> !rt_open_q[rt_free_slot[k]] && !rt_marching_q[rt_free_slot[k]] && !rt_counted_q[rt_free_slot[k]] && !rt_end_seen_q[rt_free_slot[k]] && !rt_held_q[rt_free_slot[k]])
  end
  `FTB_ASSERT(finalize_once, rt_fin_read |-> rt_alloc_q[rt_fin_slot] && !rt_final_q[rt_fin_slot])
  // a ray with proposals is also finalized when T_P falls below W, which is not followed here
  `FTB_ASSERT(
      finalize_ended,
      rt_fin_read |-> !rt_held_q[rt_fin_slot] && (rt_term_q[rt_fin_slot] || ((rt_ended_q[rt_fin_slot] || rt_proposal_q[rt_fin_slot]) && !rt_open_q[rt_fin_slot])))

endmodule

bind ftb_top ftb_props u_props (.*);
