`include "ftb_assert.svh"

module ftb_tagmgr
  import ftb_pkg::*;
#(
    parameter  int unsigned NumSlots    = NUM_SLOTS,
    parameter  int unsigned SegMax      = SEG_MAX,
    parameter  int unsigned MaxOut      = MLP_MAX_OUT,
    parameter  int unsigned QuietCycles = MLP_QUIET_CYCLES,
    parameter  int unsigned GroupSize   = 32,
    localparam int unsigned SquashW     = $clog2(SegMax + 3)
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        rst_port_ni,
    input  logic                        enc_valid_i,
    output logic                        enc_ready_o,
    input  enc_out_t                    enc_i,
    input  logic                        squash_valid_i,
    input  tag_t                        squash_i,
    output logic       [  NumSlots-1:0] slot_dead_o,
    output logic                        mlp_req_valid_o,
    input  logic                        mlp_req_ready_i,
    output logic       [     TAG_W-1:0] mlp_req_tag_o,
    output logic       [MLP_FEAT_W-1:0] mlp_req_feat_o,
    output logic                        mlp_req_head_o,
    input  logic                        mlp_rsp_valid_i,
    input  logic       [     TAG_W-1:0] mlp_rsp_tag_i,
    input  logic       [ MLP_RSP_W-1:0] mlp_rsp_data_i,
    input  logic                        seg_count_valid_i,
    input  seg_count_t                  seg_count_i,
    output logic                        seg_done_valid_o,
    output logic       [    SLOT_W-1:0] seg_done_slot_o,
    output logic                        pick_valid_o,
    input  logic                        pick_ready_i,
    output pick_t                       pick_o,
    input  logic                        rb_rd_valid_i,
    input  tag_t                        rb_rd_tag_i,
    output rb_entry_t                   rb_rd_entry_o,
    input  logic                        handback_valid_i,
    input  handback_t                   handback_i,
    output logic                        tag_error_o,
    output logic                        idle_o,
    output logic                        perf_issue_o,
    output logic                        perf_issue_proposal_o,
    output logic                        perf_stall_o,
    output logic       [   SquashW-1:0] perf_squashed_o,
    output logic                        perf_terminated_o,
    output logic                        perf_term_last_o
);

  localparam int unsigned SlotW = (NumSlots > 1) ? $clog2(NumSlots) : 1;
  localparam int unsigned IdxW = (SegMax > 1) ? $clog2(SegMax) : 1;
  localparam int unsigned CntW = $clog2(SegMax + 1);
  localparam int unsigned LocalTagW = SlotW + IdxW;
  localparam int unsigned Entries = NumSlots * (2 ** IdxW);
  localparam int unsigned OutW = $clog2(MaxOut + 1);
  localparam int unsigned CountW = OutW + 2;
  localparam logic signed [CountW-1:0] MaxCount = CountW'(MaxOut);
  localparam int unsigned QuietW = $clog2(QuietCycles + 1);
  localparam int unsigned SideW = 2 * FIX_W + 1;
  localparam int unsigned SideBankW = (Entries >= 8192) ? 3 : 0;
  localparam int unsigned SideBanks = 2 ** SideBankW;
  localparam int unsigned SideAddrW = LocalTagW - SideBankW;

  function automatic logic tag_in_range(tag_t tag);
    return (32'(tag.slot) < NumSlots) && (32'(tag.idx) < SegMax);
  endfunction

  function automatic logic [LocalTagW-1:0] local_tag(tag_t tag);
    return {SlotW'(tag.slot), IdxW'(tag.idx)};
  endfunction

  function automatic int unsigned side_bank(tag_t tag);
    return 32'(local_tag(tag)) >> SideAddrW;
  endfunction

  // quiet window
  logic                                     quiet_q;
  logic        [    QuietW-1:0]             quiet_count_q;

  // request register and credits
  logic                                     req_valid_q;
  tag_t                                     req_tag_q;
  logic                                     req_head_q;
  logic        [MLP_FEAT_W-1:0]             req_feat_q;
  logic        [ SideBanks-1:0][ SideW-1:0] side_wdata_q;
  logic signed [    CountW-1:0]             outstanding_q;
  logic signed [    CountW-1:0]             outstanding_next;
  logic                                     rsp_port;
  tag_t                                     rsp_port_tag;
  logic                                     rsp_valid_q;
  logic        [     TAG_W-1:0]             rsp_tag_q;
  logic        [ MLP_RSP_W-1:0]             rsp_data_q;
  logic                                     issue;
  logic                                     enc_held_valid;
  enc_out_t                                 enc_held;
  logic                                     credit_ok;
  logic        [           1:0][       1:0] room;
  logic                                     load;
  tag_t                                     rsp_tag;
  logic                                     rsp_take;
  logic                                     rsp_bad;
  logic                                     rsp_ok;

  // per-slot events and state
  logic        [  NumSlots-1:0]             issue_hit;
  logic        [  NumSlots-1:0]             rsp_hit;
  logic        [  NumSlots-1:0]             squash_hit;
  logic        [  NumSlots-1:0]             count_hit;
  logic        [  NumSlots-1:0]             handback_hit;
  logic                                     handback_valid_q;
  logic        [      CntW-1:0]             handback_next_q;
  logic        [      CntW-1:0]             handback_composited_q;
  logic                                     handback_terminate_q;
  logic        [  NumSlots-1:0]             pick_hit;
  logic        [  NumSlots-1:0]             push_hit;
  logic        [  NumSlots-1:0]             done_hit;
  logic        [  NumSlots-1:0][SegMax-1:0] slot_valid;
  logic        [  NumSlots-1:0][  CntW-1:0] slot_next;
  logic        [  NumSlots-1:0]             slot_dead;
  logic        [  NumSlots-1:0]             slot_wake;
  logic        [  NumSlots-1:0]             slot_done;
  logic        [  NumSlots-1:0]             slot_open;
  logic        [  NumSlots-1:0][SegMax-1:0] slot_reserved;
  logic        [  NumSlots-1:0]             slot_rsp_taken;
  logic        [  NumSlots-1:0][  CntW-1:0] slot_dropped;
  logic        [  NumSlots-1:0]             slot_term_last;

  // ready queue and pick register
  logic        [  NumSlots-1:0]             wake_take;
  logic                                     wake_out_valid;
  logic        [     SlotW-1:0]             wake_out_slot;
  logic                                     wake_busy;
  logic                                     queue_in_ready;
  logic                                     queue_out_valid;
  logic                                     queue_out_ready;
  logic        [     SlotW-1:0]             queue_out;
  logic        [       SlotW:0]             queue_count;
  logic                                     pick_valid;
  pick_t                                    queue_pick;
  pick_t                                    pick_q;
  logic                                     pick_take;

  // accounting strobe
  logic        [  NumSlots-1:0]             done_take;
  logic                                     done_out_valid;
  logic        [     SlotW-1:0]             done_out_slot;
  logic                                     done_busy;

  // return buffer read
  logic                                     rb_read_q;
  logic                                     rb_valid_q;
  logic                                     rb_next_q;
  logic                                     rb_entry_valid_q;
  logic                                     rb_entry_next_q;
  mlp_result_t                              rb_entry_result_q;
  logic        [     SideW-1:0]             rb_entry_side_q;
  mlp_result_t                              result_rdata;
  logic        [     SideW-1:0]             side_rdata;

  logic                                     tag_error_q;
  logic                                     idle_q;
  logic                                     perf_issue_q;
  logic                                     perf_issue_proposal_q;
  logic                                     perf_stall_q;
  logic        [   SquashW-1:0]             perf_squashed_q;
  logic        [   SquashW-1:0]             squashed_now;
  logic                                     perf_terminated_q;
  logic                                     perf_term_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q       <= 1'b1;
      quiet_count_q <= '0;
    end else if (quiet_q) begin
      quiet_count_q <= quiet_count_q + 1'b1;
      if (32'(quiet_count_q) == QuietCycles - 1) begin
        quiet_q <= 1'b0;
      end
    end
  end

  // responses, dropped silently in the quiet window; a response is checked against the
  // slots in the next cycle from these registers, with its slot decoded ahead of them
  assign rsp_port = mlp_rsp_valid_i && !quiet_q;
  assign rsp_port_tag = tag_t'(mlp_rsp_tag_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_hit     <= '0;
    end else begin
      rsp_valid_q <= rsp_port;
      for (int s = 0; s < NumSlots; s++) begin
        rsp_hit[s] <= rsp_port && 32'(rsp_port_tag.slot) == s && 32'(rsp_port_tag.idx) < SegMax;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_port) begin
      rsp_tag_q  <= mlp_rsp_tag_i;
      rsp_data_q <= mlp_rsp_data_i;
    end
  end

  assign rsp_tag  = tag_t'(rsp_tag_q);
  assign rsp_take = rsp_valid_q;
  // a response is good when the slot it hits has its entry reserved. rsp_hit carries the
  // range check, and the slots answer in parallel instead of through an 8,192-way select
  assign rsp_bad  = rsp_take && !(|slot_rsp_taken);
  assign rsp_ok   = rsp_take && !rsp_bad;

  // samples wait in a skid buffer so that the response check below ends at
  // registers and not at the encoder's ready
  ftb_axi_slice #(
      .Width($bits(enc_out_t))
  ) u_enc_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (enc_valid_i),
      .in_ready_o (enc_ready_o),
      .in_i       (enc_i),
      .out_valid_o(enc_held_valid),
      .out_ready_i(credit_ok),
      .out_o      (enc_held)
  );

  // a response frees its credit only once its tag has passed the check, a cycle after the
  // port, so that the request valid comes straight from its register and no bad response
  // has to take a credit back
  assign mlp_req_valid_o = req_valid_q;
  assign issue = req_valid_q && mlp_req_ready_i;
  assign outstanding_next = outstanding_q + CountW'(issue) - CountW'(rsp_ok);

  // the room is compared for each value of the issue and the check ahead of them, so the
  // ready and the check only select
  always_comb begin
    for (int i = 0; i < 2; i++) begin
      for (int r = 0; r < 2; r++) begin
        room[i][r] = outstanding_q + CountW'(i) - CountW'(r) < MaxCount;
      end
    end
  end

  assign credit_ok = !quiet_q && (!req_valid_q || issue) && room[issue][rsp_ok];
  assign load = enc_held_valid && credit_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_next;
    end
  end

  // request register, on the port reset
  always_ff @(posedge clk_i or negedge rst_port_ni) begin
    if (!rst_port_ni) begin
      req_valid_q <= 1'b0;
      req_tag_q   <= '0;
      req_head_q  <= 1'b0;
    end else if (load) begin
      req_valid_q <= 1'b1;
      req_tag_q   <= enc_held.tag;
      req_head_q  <= enc_held.head;
    end else if (issue) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      req_feat_q <= enc_held.feat;
    end
  end

  assign mlp_req_tag_o  = req_tag_q;
  assign mlp_req_feat_o = req_feat_q;
  assign mlp_req_head_o = req_head_q;

  // head, t and delta at issue, results at response. The side RAM is split into banks, each
  // written from its own copy of the fields loaded with the request, because one write
  // register would drive the data pins of all 64 macros.
  logic [SideBanks-1:0][SideW-1:0] side_bank_rdata;

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < SideBanks; b++) begin
      if (load && side_bank(enc_held.tag) == b) begin
        side_wdata_q[b] <= {enc_held.head, enc_held.t, enc_held.delta};
      end
    end
  end

  for (genvar b = 0; b < SideBanks; b++) begin : g_side_bank
    ftb_ram_1r1w #(
        .Depth(Entries / SideBanks),
        .Width(SideW)
    ) u_side_ram (
        .clk_i  (clk_i),
        .re_i   (rb_rd_valid_i && side_bank(rb_rd_tag_i) == b),
        .raddr_i(SideAddrW'(local_tag(rb_rd_tag_i))),
        .rdata_o(side_bank_rdata[b]),
        .we_i   (issue && side_bank(req_tag_q) == b),
        .waddr_i(SideAddrW'(local_tag(req_tag_q))),
        .wdata_i(side_wdata_q[b])
    );
  end

  if (SideBanks > 1) begin : g_side_select
    logic [SideBankW-1:0] side_read_bank_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        side_read_bank_q <= '0;
      end else if (rb_rd_valid_i) begin
        side_read_bank_q <= SideBankW'(side_bank(rb_rd_tag_i));
      end
    end

    assign side_rdata = side_bank_rdata[side_read_bank_q];
  end else begin : g_side_single
    assign side_rdata = side_bank_rdata[0];
  end

  ftb_ram_1r1w #(
      .Depth(Entries),
      .Width(MLP_RSP_W)
  ) u_result_ram (
      .clk_i  (clk_i),
      .re_i   (rb_rd_valid_i),
      .raddr_i(local_tag(rb_rd_tag_i)),
      .rdata_o(result_rdata),
      .we_i   (rsp_ok),
      .waddr_i(local_tag(rsp_tag)),
      .wdata_i(rsp_data_q)
  );

  // hand-backs are decoded into the slots before they are registered, so the slot
  // update starts from a local flop. Each slot takes one bit of each one-hot group rather
  // than comparing the binary slot, whose register would drive 1,024 compares
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      handback_valid_q <= 1'b0;
      handback_hit     <= '0;
    end else begin
      handback_valid_q <= handback_valid_i;
      for (int s = 0; s < NumSlots; s++) begin
        handback_hit[s] <= handback_i.hot_high[s/HB_LOW_N] && handback_i.hot_low[s%HB_LOW_N];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (handback_valid_i) begin
      handback_next_q       <= CntW'(handback_i.next_idx);
      handback_composited_q <= CntW'(handback_i.composited);
      handback_terminate_q  <= handback_i.terminate;
    end
  end

  // slot event decode
  assign pick_take = pick_valid && pick_ready_i;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      issue_hit[s]  = issue && 32'(req_tag_q.slot) == s;
      squash_hit[s] = squash_valid_i && 32'(squash_i.slot) == s;
      count_hit[s]  = seg_count_valid_i && 32'(seg_count_i.slot) == s;
      pick_hit[s]   = pick_take && 32'(pick_q.slot) == s;
      push_hit[s]   = wake_take[s];
      done_hit[s]   = done_take[s];
    end
  end

  for (genvar s = 0; s < NumSlots; s++) begin : g_slot
    ftb_tagmgr_slot #(
        .SegMax(SegMax)
    ) u_slot (
        .clk_i                (clk_i),
        .rst_ni               (rst_ni),
        .issue_i              (issue_hit[s]),
        .issue_idx_i          (IdxW'(req_tag_q.idx)),
        .rsp_i                (rsp_hit[s]),
        .rsp_idx_i            (IdxW'(rsp_tag.idx)),
        .squash_i             (squash_hit[s]),
        .count_i              (count_hit[s]),
        .count_n_i            (CntW'(seg_count_i.count)),
        .handback_i           (handback_hit[s]),
        .handback_next_i      (handback_next_q),
        .handback_composited_i(handback_composited_q),
        .handback_terminate_i (handback_terminate_q),
        .pick_i               (pick_hit[s]),
        .push_i               (push_hit[s]),
        .done_ack_i           (done_hit[s]),
        .valid_o              (slot_valid[s]),
        .next_o               (slot_next[s]),
        .dead_o               (slot_dead[s]),
        .wake_o               (slot_wake[s]),
        .done_o               (slot_done[s]),
        .open_o               (slot_open[s]),
        .reserved_o           (slot_reserved[s]),
        .rsp_taken_o          (slot_rsp_taken[s]),
        .dropped_o            (slot_dropped[s]),
        .term_last_o          (slot_term_last[s])
    );
  end

  assign slot_dead_o = slot_dead;

  // slots with a valid next entry, drained into the ready queue one a cycle
  ftb_tagmgr_drain #(
      .NumSlots (NumSlots),
      .GroupSize(GroupSize)
  ) u_wake_drain (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .pending_i  (slot_wake),
      .take_o     (wake_take),
      .out_valid_o(wake_out_valid),
      .out_slot_o (wake_out_slot),
      .busy_o     (wake_busy)
  );

  ftb_fifo #(
      .Width(SlotW),
      .Depth(NumSlots)
  ) u_ready_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (wake_out_valid),
      .in_ready_o (queue_in_ready),
      .in_i       (wake_out_slot),
      .out_valid_o(queue_out_valid),
      .out_ready_i(queue_out_ready),
      .out_o      (queue_out),
      .count_o    (queue_count)
  );

  // the next index is stable while the slot is queued, which it stays until the pick is
  // taken; the pick leaves through a skid buffer so that the queue's pop does not wait
  // on pick_ready_i
  assign queue_pick.slot = SLOT_W'(queue_out);
  assign queue_pick.idx  = CNT_W'(slot_next[queue_out]);

  ftb_axi_slice #(
      .Width($bits(pick_t))
  ) u_pick_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (queue_out_valid),
      .in_ready_o (queue_out_ready),
      .in_i       (queue_pick),
      .out_valid_o(pick_valid),
      .out_ready_i(pick_ready_i),
      .out_o      (pick_q)
  );

  assign pick_valid_o = pick_valid;
  assign pick_o       = pick_q;

  // accounted segments, one strobe a cycle
  ftb_tagmgr_drain #(
      .NumSlots (NumSlots),
      .GroupSize(GroupSize)
  ) u_done_drain (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .pending_i  (slot_done),
      .take_o     (done_take),
      .out_valid_o(done_out_valid),
      .out_slot_o (done_out_slot),
      .busy_o     (done_busy)
  );

  assign seg_done_valid_o = done_out_valid;
  assign seg_done_slot_o  = SLOT_W'(done_out_slot);

  // return buffer entry two cycles after the read, valid bit as at the read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rb_read_q  <= 1'b0;
      rb_valid_q <= 1'b0;
      rb_next_q  <= 1'b0;
    end else begin
      rb_read_q <= rb_rd_valid_i;
      if (rb_rd_valid_i) begin
        rb_valid_q <= slot_valid[SlotW'(rb_rd_tag_i.slot)][IdxW'(rb_rd_tag_i.idx)];
        rb_next_q <= (32'(rb_rd_tag_i.idx) + 1 < SegMax)
            && slot_valid[SlotW'(rb_rd_tag_i.slot)][IdxW'(32'(rb_rd_tag_i.idx) + 1)];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rb_entry_valid_q <= 1'b0;
      rb_entry_next_q  <= 1'b0;
    end else if (rb_read_q) begin
      rb_entry_valid_q <= rb_valid_q;
      rb_entry_next_q  <= rb_next_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rb_read_q) begin
      rb_entry_result_q <= result_rdata;
      rb_entry_side_q   <= side_rdata;
    end
  end

  always_comb begin
    rb_rd_entry_o.valid      = rb_entry_valid_q;
    rb_rd_entry_o.next_valid = rb_entry_next_q;
    rb_rd_entry_o.head       = rb_entry_side_q[2*FIX_W];
    rb_rd_entry_o.result     = rb_entry_result_q;
    rb_rd_entry_o.t          = rb_entry_side_q[FIX_W+:FIX_W];
    rb_rd_entry_o.delta      = rb_entry_side_q[FIX_W-1:0];
  end

  // squashed samples: the token plus entries dropped at the hand-back and response slots
  always_comb begin
    logic [CntW-1:0] handback_drop;
    logic [CntW-1:0] rsp_drop;
    handback_drop = '0;
    rsp_drop      = '0;
    for (int s = 0; s < NumSlots; s++) begin
      handback_drop = handback_drop | (handback_hit[s] ? slot_dropped[s] : '0);
      rsp_drop      = rsp_drop | ((rsp_hit[s] && !handback_hit[s]) ? slot_dropped[s] : '0);
    end
    squashed_now = SquashW'(squash_valid_i) + SquashW'(handback_drop) + SquashW'(rsp_drop);
  end

  // status and counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_error_q           <= 1'b0;
      idle_q                <= 1'b1;
      perf_issue_q          <= 1'b0;
      perf_issue_proposal_q <= 1'b0;
      perf_stall_q          <= 1'b0;
      perf_squashed_q       <= '0;
      perf_terminated_q     <= 1'b0;
      perf_term_last_q      <= 1'b0;
    end else begin
      tag_error_q <= rsp_bad;
      idle_q <= (outstanding_q == '0) && !rsp_valid_q && !enc_held_valid && !req_valid_q && !(|slot_open) && !wake_busy && !done_busy;
      perf_issue_q <= issue;
      perf_issue_proposal_q <= issue && req_head_q;
      perf_stall_q <= req_valid_q && !mlp_req_ready_i;
      perf_squashed_q <= squashed_now;
      perf_terminated_q <= handback_valid_q && handback_terminate_q;
      perf_term_last_q <= |(handback_hit & slot_term_last);
    end
  end

  assign tag_error_o           = tag_error_q;
  assign idle_o                = idle_q;
  assign perf_issue_o          = perf_issue_q;
  assign perf_issue_proposal_o = perf_issue_proposal_q;
  assign perf_stall_o          = perf_stall_q;
  assign perf_squashed_o       = perf_squashed_q;
  assign perf_terminated_o     = perf_terminated_q;
  assign perf_term_last_o      = perf_term_last_q;

  // invariants
  `FTB_ASSERT_HS(mlp_req_hold, mlp_req_valid_o, mlp_req_ready_i, {mlp_req_tag_o, mlp_req_feat_o,
                                                                  mlp_req_head_o})
  `FTB_ASSERT_HS(pick_hold, pick_valid_o, pick_ready_i, pick_o)
  `FTB_ASSERT(outstanding_limit, outstanding_q <= MaxCount && outstanding_q >= 0)
  `FTB_ASSERT(issue_with_credit, issue |-> outstanding_q < MaxCount)
  `FTB_ASSERT(room_matches_count, credit_ok |-> outstanding_next < MaxCount)
  `FTB_ASSERT(rsp_bad_matches_tag, rsp_take |-> rsp_bad == (!tag_in_range(rsp_tag
                                   ) || !slot_reserved[SlotW'(rsp_tag.slot)][IdxW'(rsp_tag.idx)]))
  `FTB_ASSERT(rsp_hit_matches_tag, rsp_take && tag_in_range(rsp_tag
                                   ) |-> rsp_hit[SlotW'(rsp_tag.slot)])
  `FTB_ASSERT(rsp_hit_one, $onehot0(rsp_hit))
  `FTB_ASSERT(quiet_no_request, quiet_q |-> !mlp_req_valid_o)
  `FTB_ASSERT(enc_tag_range, enc_valid_i |-> tag_in_range(enc_i.tag))
  `FTB_ASSERT_HS(enc_hold, enc_valid_i, enc_ready_o, enc_i)
  `FTB_ASSERT(squash_tag_range, squash_valid_i |-> tag_in_range(squash_i))
  `FTB_ASSERT(
      count_range,
      seg_count_valid_i |-> 32'(seg_count_i.slot) < NumSlots && 32'(seg_count_i.count) <= SegMax)
  `FTB_ASSERT(
      handback_range,
      handback_valid_i |-> 32'(handback_i.slot) < NumSlots && 32'(handback_i.next_idx) <= SegMax)
  `FTB_ASSERT(
      handback_high_group,
      handback_i.hot_high == (handback_valid_i ? HB_HIGH_N'(1) << (32'(handback_i.slot) / HB_LOW_N) : '0))
  `FTB_ASSERT(
      handback_low_group,
      handback_i.hot_low == (handback_valid_i ? HB_LOW_N'(1) << (32'(handback_i.slot) % HB_LOW_N) : '0))
  `FTB_ASSERT(read_range, rb_rd_valid_i |-> tag_in_range(rb_rd_tag_i))
  `FTB_ASSERT(queue_never_full, wake_out_valid |-> queue_in_ready)
  `FTB_ASSERT(request_of_open_segment, req_valid_q |-> !slot_done[SlotW'(req_tag_q.slot)])
  `FTB_ASSERT(queue_bound, 32'(queue_count) <= NumSlots)
  `FTB_ASSERT_KNOWN(req_valid_known, mlp_req_valid_o)
  `FTB_ASSERT_KNOWN(pick_valid_known, pick_valid_o)
  `FTB_ASSERT_KNOWN(seg_done_known, seg_done_valid_o)
  `FTB_ASSERT_KNOWN(rsp_valid_known, mlp_rsp_valid_i)
`ifndef FTB_NO_ASSERT
  // every issued sample is composited or squashed exactly once, so the totals
  // balance whenever nothing is in flight
  logic [31:0] issued_total_q;
  logic [31:0] tokens_total_q;
  logic [31:0] composited_total_q;
  logic [31:0] squashed_total_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_total_q     <= '0;
      tokens_total_q     <= '0;
      composited_total_q <= '0;
      squashed_total_q   <= '0;
    end else begin
      issued_total_q <= issued_total_q + 32'(issue);
      tokens_total_q <= tokens_total_q + 32'(squash_valid_i);
      if (handback_valid_q) begin
        composited_total_q <= composited_total_q + 32'(handback_composited_q);
      end
      squashed_total_q <= squashed_total_q + 32'(squashed_now);
    end
  end

  `FTB_ASSERT(settled_once,
              idle_q |-> issued_total_q + tokens_total_q == composited_total_q + squashed_total_q)
  `FTB_ASSERT(settled_bound,
              issued_total_q + tokens_total_q >= composited_total_q + squashed_total_q)
`endif
  `FTB_COVER(full_credit, outstanding_q == MaxCount)
  `FTB_COVER(wake_at_handback, $rose(|slot_wake) && $past(handback_valid_q))
  `FTB_COVER(term_last, perf_term_last_o)

endmodule
