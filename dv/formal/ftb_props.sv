`include "ftb_assert.svh"

module ftb_props
  import ftb_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_sync_n,
    input logic                       march_sample_valid,
    input logic                       march_sample_ready,
    input sample_t                    march_sample,
    input logic                       squash_valid,
    input tag_t                       squash,
    input logic                       mlp_req_valid_o,
    input logic                       mlp_req_ready_i,
    input logic       [    TAG_W-1:0] mlp_req_tag_o,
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
    input march_req_t [NUM_LANES-1:0] march_req
);

  logic rst_ni;

  assign rst_ni = rst_sync_n;

  // per tag: sent by the marcher, settled by a composite or a squash, held by the MLP
  logic [NUM_SLOTS-1:0][SEG_MAX-1:0]            sent_q;
  logic [NUM_SLOTS-1:0][SEG_MAX-1:0]            settled_q;
  logic [NUM_SLOTS-1:0][SEG_MAX-1:0]            at_mlp_q;
  logic [NUM_SLOTS-1:0][SEG_MAX-1:0][FIX_W-1:0] t_q;
  logic [NUM_SLOTS-1:0][  CNT_W-1:0]            count_q;
  logic [NUM_SLOTS-1:0]                         known_q;
  logic [NUM_SLOTS-1:0][  FIX_W-1:0]            last_t_q;
  logic [NUM_SLOTS-1:0]                         last_valid_q;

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
          last_t_q[handback.slot]     <= handback_last_t;
          last_valid_q[handback.slot] <= 1'b1;
        end
      end
      if (seg_done_valid) begin
        sent_q[seg_done_slot]    <= '0;
        settled_q[seg_done_slot] <= '0;
        known_q[seg_done_slot]   <= 1'b0;
      end
      for (int k = 0; k < NUM_LANES; k++) begin
        if (first_take[k]) begin
          last_valid_q[march_req[k].slot] <= 1'b0;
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

  // each ray's samples are composited in increasing t
  `FTB_ASSERT(composite_from_next, handback_valid |-> handback_start <= handback.next_idx)
  `FTB_ASSERT(
      composite_after_last,
      handback_valid && handback.composited != '0 && last_valid_q[handback.slot] |-> handback_first_t > last_t_q[handback.slot])
  for (genvar i = 1; i < SEG_MAX; i++) begin : g_order
    `FTB_ASSERT(composite_increasing,
                handback_valid && handback_range[i] && handback_range[i-1]
                |-> t_q[handback.slot][i] > t_q[handback.slot][i-1])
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

endmodule

bind ftb_top ftb_props u_props (.*);
