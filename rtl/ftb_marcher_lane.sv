`include "ftb_assert.svh"

module ftb_marcher_lane
  import ftb_pkg::*;
#(
    parameter int unsigned Lane = 0,
    parameter int unsigned NumThreads = 6,
    parameter int unsigned QueueDepth = 8,
    parameter int unsigned SegEndDepth = 2,
    localparam int unsigned CreditW = $clog2(QueueDepth + 1),
    localparam int unsigned RayAddrW = SLOT_W - LANE_W,
    localparam int unsigned SegCountW = $clog2(SegEndDepth + 1)
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [FIX_W-1:0] dt_i,

    input  logic       req_valid_i,
    output logic       req_ready_o,
    input  march_req_t req_i,

    output logic     seg_end_valid_o,
    input  logic     seg_end_ready_i,
    output seg_end_t seg_end_o,

    output logic    sample_valid_o,
    input  logic    sample_ready_i,
    output sample_t sample_o,

    output logic busy_o
);

  localparam int unsigned RayDepth = 1 << RayAddrW;
  localparam int unsigned TW = FIX_W + 1;
  localparam logic [FIX_W-1:0] TMax = '1;

  typedef struct packed {
    logic [SLOT_W-1:0]     slot;
    logic [IDX_W-1:0]      idx;
    logic [2:0][FIX_W-1:0] pos;
    logic [FIX_W-1:0]      t;
  } queue_entry_t;

  function automatic logic [NumThreads-1:0] lowest(logic [NumThreads-1:0] request);
    return request & (~request + 1'b1);
  endfunction

  // two threads cover the step loop, more hide the segment turnover
  if (NumThreads < 2) begin : g_thread_check
    $fatal(1, "NumThreads must be at least 2");
  end

  // thread control
  logic [NumThreads-1:0] alloc_q;
  logic [NumThreads-1:0] loaded_q;
  logic [NumThreads-1:0] stepping_q;
  logic [NumThreads-1:0] done_q;
  logic [NumThreads-1:0] inside_q;

  // thread context
  logic [NumThreads-1:0][SLOT_W-1:0] slot_q;
  logic [NumThreads-1:0][TW-1:0] t_q;
  logic [NumThreads-1:0][CNT_W-1:0] count_q;
  logic [NumThreads-1:0][CNT_W-1:0] len_q;
  logic [NumThreads-1:0][FIX_W-1:0] far_q;
  logic [NumThreads-1:0][2:0][FIX_W-1:0] org_q;
  logic [NumThreads-1:0][2:0][FIX_W-1:0] dir_q;

  // request intake
  logic accept;
  logic [NumThreads-1:0] free_thread;
  logic [RayAddrW-1:0] req_addr;

  assign req_ready_o = !(&alloc_q);
  assign accept = req_valid_i && req_ready_o;
  assign req_addr = req_i.slot[SLOT_W-1:LANE_W];

  assign free_thread = lowest(~alloc_q);

  // ray geometry and resume state, inv and parallel kept for skipping
  /* verilator lint_off UNUSEDSIGNAL */
  geom_t geom_rdata;
  logic [FIX_W-1:0] resume_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  logic retire;
  logic [NumThreads-1:0] retire_thread;
  logic [FIX_W-1:0] retire_next_t;
  logic [SLOT_W-1:0] retire_slot;

  ftb_ram_1r1w #(
      .Depth(RayDepth),
      .Width($bits(geom_t))
  ) u_geom_ram (
      .clk_i  (clk_i),
      .re_i   (accept && !req_i.first),
      .raddr_i(req_addr),
      .rdata_o(geom_rdata),
      .we_i   (accept && req_i.first),
      .waddr_i(req_addr),
      .wdata_i(req_i.geom)
  );

  ftb_ram_1r1w #(
      .Depth(RayDepth),
      .Width(FIX_W)
  ) u_resume_ram (
      .clk_i  (clk_i),
      .re_i   (accept && !req_i.first),
      .raddr_i(req_addr),
      .rdata_o(resume_rdata),
      .we_i   (retire),
      .waddr_i(retire_slot[SLOT_W-1:LANE_W]),
      .wdata_i(retire_next_t)
  );

  // geometry select, one cycle after the accept
  logic fetch_valid_q;
  logic [NumThreads-1:0] fetch_thread_q;
  logic [SLOT_W-1:0] fetch_slot_q;
  logic fetch_first_q;
  logic [CNT_W-1:0] fetch_len_q;
  logic [FIX_W-1:0] fetch_t_q;
  logic [2:0][FIX_W-1:0] fetch_org_q;
  logic [2:0][FIX_W-1:0] fetch_dir_q;
  logic [FIX_W-1:0] fetch_far_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_valid_q <= 1'b0;
    end else begin
      fetch_valid_q <= accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      fetch_thread_q <= free_thread;
      fetch_slot_q   <= req_i.slot;
      fetch_first_q  <= req_i.first;
      fetch_len_q    <= req_i.len;
      fetch_t_q      <= req_i.t_start;
      fetch_org_q    <= req_i.geom.org;
      fetch_dir_q    <= req_i.geom.dir;
      fetch_far_q    <= req_i.geom.t_far;
    end
  end

  // context load, two cycles after the accept
  logic load_valid_q;
  logic [NumThreads-1:0] load_thread_q;
  logic [SLOT_W-1:0] load_slot_q;
  logic [CNT_W-1:0] load_len_q;
  logic [FIX_W-1:0] load_t_q;
  logic [2:0][FIX_W-1:0] load_org_q;
  logic [2:0][FIX_W-1:0] load_dir_q;
  logic [FIX_W-1:0] load_far_q;
  logic load_inside;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_valid_q <= 1'b0;
    end else begin
      load_valid_q <= fetch_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_valid_q) begin
      load_thread_q <= fetch_thread_q;
      load_slot_q   <= fetch_slot_q;
      load_len_q    <= fetch_len_q;
      load_t_q      <= fetch_t_q;
      load_org_q    <= fetch_first_q ? fetch_org_q : geom_rdata.org;
      load_dir_q    <= fetch_first_q ? fetch_dir_q : geom_rdata.dir;
      load_far_q    <= fetch_first_q ? fetch_far_q : geom_rdata.t_far;
    end
  end

  assign load_inside = load_t_q <= load_far_q;

  // step issue
  logic [CreditW-1:0] credit_q;
  logic [NumThreads-1:0] eligible;
  logic [NumThreads-1:0] eligible_after;
  logic [NumThreads-1:0] after_q;
  logic [NumThreads-1:0] step_thread;
  logic issue;
  logic [SLOT_W-1:0] step_slot;
  logic [TW-1:0] step_t;
  logic [CNT_W-1:0] step_count;
  logic [CNT_W-1:0] step_len;
  logic [2:0][FIX_W-1:0] step_org;
  logic [2:0][FIX_W-1:0] step_dir;

  assign eligible = loaded_q & ~done_q & ~stepping_q;

  // round robin, threads above the last one issued go first
  assign eligible_after = eligible & after_q;
  assign step_thread = lowest((eligible_after != '0) ? eligible_after : eligible);
  assign issue = (eligible != '0) && (credit_q != '0);

  always_comb begin
    step_slot  = '0;
    step_t     = '0;
    step_count = '0;
    step_len   = '0;
    step_org   = '0;
    step_dir   = '0;
    for (int th = 0; th < NumThreads; th++) begin
      if (step_thread[th]) begin
        step_slot |= slot_q[th];
        step_t |= t_q[th];
        step_count |= count_q[th];
        step_len |= len_q[th];
        step_org |= org_q[th];
        step_dir |= dir_q[th];
      end
    end
  end

  // step write-back, one cycle after the issue
  logic step_valid_q;
  logic [NumThreads-1:0] step_thread_q;
  logic [TW-1:0] step_t_q;
  logic step_last_q;
  logic [FIX_W-1:0] step_far;
  logic step_inside;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_valid_q <= 1'b0;
      after_q <= '0;
    end else begin
      step_valid_q <= issue;
      if (issue) begin
        after_q <= ~((step_thread << 1) - 1'b1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      step_thread_q <= step_thread;
      step_t_q      <= step_t + TW'(dt_i);
      step_last_q   <= (step_count + 1'b1) == step_len;
    end
  end

  always_comb begin
    step_far = '0;
    for (int th = 0; th < NumThreads; th++) begin
      if (step_thread_q[th]) begin
        step_far |= far_q[th];
      end
    end
  end

  assign step_inside = step_t_q <= TW'(step_far);

  // retirement
  logic [NumThreads-1:0] finished;
  logic seg_fifo_ready;
  logic [SegCountW-1:0] unused_seg_count;
  seg_end_t retire_seg_end;

  assign finished = loaded_q & done_q & ~stepping_q;

  logic [TW-1:0] retire_t;
  logic [CNT_W-1:0] retire_count;
  logic retire_inside;

  assign retire_thread = lowest(finished);
  assign retire = (finished != '0) && seg_fifo_ready;

  always_comb begin
    retire_slot   = '0;
    retire_t      = '0;
    retire_count  = '0;
    retire_inside = 1'b0;
    for (int th = 0; th < NumThreads; th++) begin
      if (retire_thread[th]) begin
        retire_slot |= slot_q[th];
        retire_t |= t_q[th];
        retire_count |= count_q[th];
        retire_inside |= inside_q[th];
      end
    end
  end

  assign retire_next_t = retire_t[FIX_W] ? TMax : retire_t[FIX_W-1:0];

  always_comb begin
    retire_seg_end.slot   = retire_slot;
    retire_seg_end.count  = retire_count;
    retire_seg_end.next_t = retire_next_t;
    retire_seg_end.ended  = !retire_inside || (retire_count == '0);
    retire_seg_end.contact = 1'b0;
  end

  // the resume write lands in the retire cycle, the end leaves the fifo a cycle later
  ftb_fifo #(
      .Width($bits(seg_end_t)),
      .Depth(SegEndDepth)
  ) u_seg_end_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (retire),
      .in_ready_o (seg_fifo_ready),
      .in_i       (retire_seg_end),
      .out_valid_o(seg_end_valid_o),
      .out_ready_i(seg_end_ready_i),
      .out_o      (seg_end_o),
      .count_o    (unused_seg_count)
  );

  // thread state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q    <= '0;
      loaded_q   <= '0;
      stepping_q <= '0;
      done_q     <= '0;
      inside_q   <= '0;
    end else begin
      for (int th = 0; th < NumThreads; th++) begin
        if (accept && free_thread[th]) begin
          alloc_q[th] <= 1'b1;
        end
        if (load_valid_q && load_thread_q[th]) begin
          loaded_q[th] <= 1'b1;
          inside_q[th] <= load_inside;
          done_q[th]   <= !load_inside || (load_len_q == '0);
        end
        if (issue && step_thread[th]) begin
          stepping_q[th] <= 1'b1;
        end
        if (step_valid_q && step_thread_q[th]) begin
          stepping_q[th] <= 1'b0;
          inside_q[th]   <= step_inside;
          done_q[th]     <= !step_inside || step_last_q;
        end
        if (retire && retire_thread[th]) begin
          alloc_q[th]  <= 1'b0;
          loaded_q[th] <= 1'b0;
          done_q[th]   <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int th = 0; th < NumThreads; th++) begin
      if (load_valid_q && load_thread_q[th]) begin
        slot_q[th]  <= load_slot_q;
        t_q[th]     <= TW'(load_t_q);
        count_q[th] <= '0;
        len_q[th]   <= load_len_q;
        far_q[th]   <= load_far_q;
        org_q[th]   <= load_org_q;
        dir_q[th]   <= load_dir_q;
      end
      if (issue && step_thread[th]) begin
        count_q[th] <= count_q[th] + 1'b1;
      end
      if (step_valid_q && step_thread_q[th]) begin
        t_q[th] <= step_t_q;
      end
    end
  end

  // sample position
  logic pos_valid;
  queue_entry_t pos_entry;

  ftb_marcher_pos u_pos (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (issue),
      .in_slot_i  (step_slot),
      .in_idx_i   (step_count[IDX_W-1:0]),
      .in_t_i     (step_t[FIX_W-1:0]),
      .in_org_i   (step_org),
      .in_dir_i   (step_dir),
      .out_valid_o(pos_valid),
      .out_slot_o (pos_entry.slot),
      .out_idx_o  (pos_entry.idx),
      .out_t_o    (pos_entry.t),
      .out_pos_o  (pos_entry.pos)
  );

  // sample queue, filled against credits
  /* verilator lint_off UNUSEDSIGNAL */
  logic queue_ready;
  logic [CreditW-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic queue_pop;
  queue_entry_t queue_out;

  ftb_fifo #(
      .Width($bits(queue_entry_t)),
      .Depth(QueueDepth)
  ) u_sample_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (pos_valid),
      .in_ready_o (queue_ready),
      .in_i       (pos_entry),
      .out_valid_o(sample_valid_o),
      .out_ready_i(sample_ready_i),
      .out_o      (queue_out),
      .count_o    (queue_count)
  );

  assign queue_pop = sample_valid_o && sample_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= CreditW'(QueueDepth);
    end else begin
      credit_q <= credit_q - CreditW'(issue) + CreditW'(queue_pop);
    end
  end

  always_comb begin
    sample_o.slot  = queue_out.slot;
    sample_o.idx   = queue_out.idx;
    sample_o.pos   = queue_out.pos;
    sample_o.t     = queue_out.t;
    sample_o.delta = dt_i;
  end

  assign busy_o = (|alloc_q) || (credit_q != CreditW'(QueueDepth)) || seg_end_valid_o;

`ifndef FTB_NO_ASSERT
  // samples issued but not yet queued
  int unsigned pos_pending;
  logic [RayDepth-1:0] in_flight_q;
  logic [RayDepth-1:0] order_valid_q;
  logic [FIX_W-1:0] order_t_q[RayDepth];
  logic [RayAddrW-1:0] step_addr;
  logic order_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_pending <= 0;
    end else begin
      pos_pending <= pos_pending + 32'(issue) - 32'(pos_valid);
    end
  end

  // one segment per slot, from request to segment end
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else begin
      if (seg_end_valid_o && seg_end_ready_i) begin
        in_flight_q[seg_end_o.slot[SLOT_W-1:LANE_W]] <= 1'b0;
      end
      if (accept) begin
        in_flight_q[req_addr] <= 1'b1;
      end
    end
  end

  // increasing t per slot, restarted by a first segment
  assign step_addr = step_slot[SLOT_W-1:LANE_W];
  assign order_ok  = !order_valid_q[step_addr] || (step_t[FIX_W-1:0] > order_t_q[step_addr]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_valid_q <= '0;
    end else begin
      if (issue) begin
        order_valid_q[step_addr] <= 1'b1;
        order_t_q[step_addr] <= step_t[FIX_W-1:0];
      end
      if (accept && req_i.first) begin
        order_valid_q[req_addr] <= 1'b0;
      end
    end
  end

  `FTB_ASSERT(req_lane, req_valid_i |-> (32'(req_i.slot[LANE_W-1:0]) == Lane))
  `FTB_ASSERT(req_len_range, req_valid_i |-> (req_i.len != '0) && (32'(req_i.len) <= SEG_MAX))
  `FTB_ASSERT(req_one_per_slot, accept |-> !in_flight_q[req_addr])
  `FTB_ASSERT(req_resume_match, fetch_valid_q && !fetch_first_q |-> resume_rdata == fetch_t_q)
  `FTB_ASSERT(thread_loaded_allocated, (loaded_q & ~alloc_q) == '0)
  `FTB_ASSERT(thread_stepping_active, (stepping_q & ~(loaded_q & ~done_q)) == '0)
  `FTB_ASSERT(thread_one_stepping, $countones(stepping_q) <= 1)
  `FTB_ASSERT(thread_one_hot, $onehot0(fetch_thread_q) || !fetch_valid_q)
  `FTB_ASSERT(thread_count_bound, 32'($countones(alloc_q)) <= NumThreads)
  `FTB_ASSERT(thread_load_free, load_valid_q |-> ((load_thread_q & alloc_q & ~loaded_q) != '0))
  `FTB_ASSERT(step_count_bound, issue |-> step_count < step_len)
  `FTB_ASSERT(step_inside_far, issue |-> ((step_thread & inside_q) != '0) && !step_t[FIX_W])
  `FTB_ASSERT(sample_t_increasing, issue |-> order_ok)
  `FTB_ASSERT(credit_bound, 32'(credit_q) <= QueueDepth)
  `FTB_ASSERT(credit_balance, 32'(credit_q) + pos_pending + 32'(queue_count) == QueueDepth)
  `FTB_ASSERT(queue_no_overflow, pos_valid |-> queue_ready)
  `FTB_ASSERT(seg_end_after_resume, retire |-> seg_fifo_ready)
  `FTB_ASSERT_HS(req_stable, req_valid_i, req_ready_o, req_i)
  `FTB_ASSERT_HS(seg_end_stable, seg_end_valid_o, seg_end_ready_i, seg_end_o)
  `FTB_ASSERT_HS(sample_stable, sample_valid_o, sample_ready_i, sample_o)
  `FTB_ASSERT_KNOWN(req_ready_known, req_ready_o)
  `FTB_ASSERT_KNOWN(seg_end_valid_known, seg_end_valid_o)
  `FTB_ASSERT_KNOWN(sample_valid_known, sample_valid_o)
  `FTB_ASSERT(seg_end_known, seg_end_valid_o |-> !$isunknown(seg_end_o))
  `FTB_COVER(all_threads_busy, &alloc_q)
  `FTB_COVER(credit_empty, (credit_q == '0) && (|eligible))
  `FTB_COVER(retire_blocked, (|finished) && !seg_fifo_ready)
`endif

endmodule
