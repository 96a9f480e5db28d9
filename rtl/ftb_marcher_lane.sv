`include "ftb_assert.svh"

module ftb_marcher_lane
  import ftb_pkg::*;
  import ftb_marcher_pkg::*;
#(
    parameter int unsigned Lane = 0,
    parameter int unsigned NumWalkers = 2,
    parameter int unsigned NumThreads = 16,
    parameter int unsigned QueueDepth = 16,
    parameter int unsigned SegEndDepth = 2,
    parameter int unsigned RecipW = 27,
    parameter int unsigned RecipExp = 26,
    localparam int unsigned RayAddrW = SLOT_W - LANE_W,
    localparam int unsigned SegCountW = $clog2(SegEndDepth + 1)
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [    FIX_W-1:0] dt_i,
    input logic [   RecipW-1:0] recip_i,
    input logic [          3:0] contact_i,
    input logic                 proposal_i,
    input logic [ PROP_P_W-1:0] prop_p_i,
    input logic [NUM_SLOTS-1:0] slot_dead_i,

    input logic    occ_wr_valid_i,
    input occ_wr_t occ_wr_i,

    input  logic       req_valid_i,
    output logic       req_ready_o,
    input  march_req_t req_i,

    output logic     seg_end_valid_o,
    input  logic     seg_end_ready_i,
    output seg_end_t seg_end_o,

    output logic    sample_valid_o,
    input  logic    sample_ready_i,
    output sample_t sample_o,

    output logic       busy_o,
    output lane_perf_t perf_o
);

  localparam int unsigned RayDepth = 1 << RayAddrW;
  localparam int unsigned TW = FIX_W + 1;
  localparam int unsigned WalkerW = (NumWalkers > 1) ? $clog2(NumWalkers) : 1;
  localparam int unsigned BoundW = 29;
  localparam int unsigned BoundMarginShift = 13;
  localparam logic [BoundW-1:0] ParallelBound = BoundW'(1 << 28);
  localparam logic [FIX_W-1:0] TMax = '1;

  typedef struct packed {
    logic             prev_occupied;
    interval_t        walk;
    logic [FIX_W-1:0] t;
  } resume_t;

  if (NumWalkers < 2) begin : g_walker_check
    $fatal(1, "NumWalkers must be at least 2");
  end

  // walker ports
  logic [NumWalkers-1:0][NumThreads-1:0] walk_free;
  logic [NumWalkers-1:0] walk_alloc;
  logic [NumWalkers-1:0] walk_load;
  logic [NumWalkers-1:0] walk_retire_valid;
  logic [NumWalkers-1:0] walk_retire_ready;
  logic [NumWalkers-1:0][SLOT_W-1:0] walk_retire_slot;
  logic [NumWalkers-1:0][TW-1:0] walk_retire_t;
  logic [NumWalkers-1:0][CNT_W-1:0] walk_retire_count;
  logic [NumWalkers-1:0] walk_retire_ended;
  logic [NumWalkers-1:0] walk_retire_contact;
  logic [NumWalkers-1:0] walk_retire_prev_occ;
  logic [NumWalkers-1:0] walk_retire_proposal;
  logic [NumWalkers-1:0] walk_retire_main;
  logic [NumWalkers-1:0] walk_retire_done;
  interval_t [NumWalkers-1:0] walk_retire_walk;
  cursor_t [NumWalkers-1:0] walk_retire_cursor;
  logic [NumWalkers-1:0] walk_sample_valid;
  logic [NumWalkers-1:0] walk_sample_ready;
  sample_t [NumWalkers-1:0] walk_sample;
  logic [NumWalkers-1:0] walk_busy;
  logic [NumWalkers-1:0] walk_point;
  logic [NumWalkers-1:0] walk_skip;
  logic [NumWalkers-1:0] walk_credit;
  logic [NumWalkers-1:0] walk_held;

  // request intake, taking turns between walkers that have a free thread
  logic accept;
  logic [NumWalkers-1:0] walk_has_free;
  logic [WalkerW-1:0] intake_walker;
  logic [NumThreads-1:0] free_thread;
  logic [RayAddrW-1:0] req_addr;

  for (genvar walker = 0; walker < NumWalkers; walker++) begin : g_has_free
    assign walk_has_free[walker] = walk_free[walker] != '0;
  end

  assign req_ready_o = walk_has_free != '0;
  assign accept = req_valid_i && req_ready_o;
  assign req_addr = req_i.slot[SLOT_W-1:LANE_W];

  ftb_marcher_turn #(
      .NumWalkers(NumWalkers)
  ) u_intake_turn (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(walk_has_free),
      .ready_i  (accept),
      .take_i   (accept),
      .pick_o   (intake_walker),
      .grant_o  (walk_alloc)
  );

  assign free_thread = walk_free[intake_walker];

  // ray geometry, resume state and main cursor
  geom_t geom_rdata;
  resume_t resume_rdata;
  resume_t resume_wdata;
  cursor_t cursor_rdata;
  cursor_t cursor_wdata;
  logic retire;
  logic retire_main;
  logic retire_proposal;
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
      .Width($bits(resume_t))
  ) u_resume_ram (
      .clk_i  (clk_i),
      .re_i   (accept && !req_i.first),
      .raddr_i(req_addr),
      .rdata_o(resume_rdata),
      .we_i   (retire && !retire_main),
      .waddr_i(retire_slot[SLOT_W-1:LANE_W]),
      .wdata_i(resume_wdata)
  );

  ftb_ram_1r1w #(
      .Depth(RayDepth),
      .Width($bits(cursor_t))
  ) u_cursor_ram (
      .clk_i  (clk_i),
      .re_i   (accept && !req_i.first),
      .raddr_i(req_addr),
      .rdata_o(cursor_rdata),
      .we_i   (retire && (retire_main || retire_proposal)),
      .waddr_i(retire_slot[SLOT_W-1:LANE_W]),
      .wdata_i(cursor_wdata)
  );

  // geometry select, one cycle after the accept
  logic fetch_valid_q;
  logic [WalkerW-1:0] fetch_walker_q;
  logic [NumThreads-1:0] fetch_thread_q;
  logic [SLOT_W-1:0] fetch_slot_q;
  logic fetch_first_q;
  logic fetch_proposal_q;
  logic fetch_main_q;
  logic fetch_main_first_q;
  prop_counts_t fetch_counts_q;
  logic [CNT_W-1:0] fetch_len_q;
  logic [FIX_W-1:0] fetch_t_q;
  geom_t fetch_geom_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_valid_q <= 1'b0;
    end else begin
      fetch_valid_q <= accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      fetch_walker_q     <= intake_walker;
      fetch_thread_q     <= free_thread;
      fetch_slot_q       <= req_i.slot;
      fetch_first_q      <= req_i.first;
      fetch_proposal_q   <= proposal_i && req_i.proposal;
      fetch_main_q       <= proposal_i && !req_i.proposal;
      fetch_main_first_q <= req_i.main_first;
      fetch_counts_q     <= req_i.counts;
      fetch_len_q        <= req_i.len;
      fetch_t_q          <= req_i.t_start;
      fetch_geom_q       <= req_i.geom;
    end
  end

  // magnitude of the reciprocals, two cycles after the accept
  logic load_valid_q;
  logic [WalkerW-1:0] load_walker_q;
  logic [NumThreads-1:0] load_thread_q;
  logic [SLOT_W-1:0] load_slot_q;
  logic [CNT_W-1:0] load_len_q;
  logic [FIX_W-1:0] load_t_q;
  logic load_prev_occ_q;
  logic load_proposal_q;
  logic load_main_q;
  interval_t load_walk_q;
  logic [SEEN_W-1:0] load_seen_q;
  logic [GRID_PHASE_W-1:0] load_anchor_q;
  prop_counts_t load_codes_q;
  logic [2:0][FIX_W-1:0] load_org_q;
  logic [2:0][FIX_W-1:0] load_dir_q;
  logic [2:0] load_parallel_q;
  logic [FIX_W-1:0] load_far_q;
  logic [2:0][INV_W-1:0] load_inv_abs_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_valid_q <= 1'b0;
    end else begin
      load_valid_q <= fetch_valid_q;
    end
  end

  // codes of the first main segment
  prop_counts_t fetch_codes;
  logic fetch_code_high;

  always_comb begin
    fetch_code_high = 1'b0;
    for (int index = 0; index < SEG_MAX; index++) begin
      if (SEEN_W'(index) >= cursor_rdata.prop_n) begin
        fetch_codes[index] = '0;
      end else if (fetch_counts_q[index] > PROP_COUNT_W'(prop_p_i) + 1'b1) begin
        fetch_codes[index] = PROP_COUNT_W'(prop_p_i) + 1'b1;
        fetch_code_high = 1'b1;
      end else begin
        fetch_codes[index] = fetch_counts_q[index];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_valid_q) begin
      geom_t geom;
      geom = fetch_first_q ? fetch_geom_q : geom_rdata;
      load_walker_q   <= fetch_walker_q;
      load_thread_q   <= fetch_thread_q;
      load_slot_q     <= fetch_slot_q;
      load_len_q      <= fetch_len_q;
      load_t_q        <= fetch_main_q ? cursor_rdata.t : fetch_t_q;
      load_prev_occ_q <= !fetch_first_q && resume_rdata.prev_occupied;
      load_proposal_q <= fetch_proposal_q;
      load_main_q     <= fetch_main_q;
      if (fetch_first_q) begin
        load_walk_q <= INTERVAL_START;
      end else if (fetch_main_q) begin
        load_walk_q <= cursor_rdata.walk;
      end else begin
        load_walk_q <= resume_rdata.walk;
      end
      load_seen_q     <= cursor_rdata.seen;
      load_anchor_q   <= cursor_rdata.anchor;
      load_codes_q    <= fetch_main_first_q ? fetch_codes : cursor_rdata.codes;
      load_org_q      <= geom.org;
      load_dir_q      <= geom.dir;
      load_parallel_q <= geom.parallel;
      load_far_q      <= geom.t_far;
      for (int axis = 0; axis < 3; axis++) begin
        load_inv_abs_q[axis] <= geom.inv[axis][INV_W-1] ? -geom.inv[axis] : geom.inv[axis];
      end
    end
  end

  // context write, three cycles after the accept; the bound is the reciprocal less a margin
  // that covers its rounding, so the skip never passes a face
  logic [2:0][BoundW-1:0] load_bound;
  logic [TW:0] load_far_less;

  always_comb begin
    for (int axis = 0; axis < 3; axis++) begin
      logic [BoundW-1:0] magnitude;
      magnitude = BoundW'(load_inv_abs_q[axis]);
      if (load_parallel_q[axis]) begin
        load_bound[axis] = ParallelBound;
      end else begin
        load_bound[axis] = magnitude - (magnitude >> BoundMarginShift) - 1'b1;
      end
    end
  end

  assign load_far_less = (TW + 1)'(load_far_q) - (TW + 1)'(dt_i);

  // retirement, one thread a cycle, taking turns between walkers
  logic [WalkerW-1:0] retire_walker;
  logic seg_fifo_ready;
  logic [SegCountW-1:0] unused_seg_count;
  seg_end_t retire_seg_end;
  logic [TW-1:0] retire_t;
  logic [CNT_W-1:0] retire_count;

  assign retire = (walk_retire_valid != '0) && seg_fifo_ready;

  ftb_marcher_turn #(
      .NumWalkers(NumWalkers)
  ) u_retire_turn (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(walk_retire_valid),
      .ready_i  (retire),
      .take_i   (retire),
      .pick_o   (retire_walker),
      .grant_o  (walk_retire_ready)
  );

  assign retire_slot = walk_retire_slot[retire_walker];
  assign retire_t = walk_retire_t[retire_walker];
  assign retire_count = walk_retire_count[retire_walker];

  assign retire_main = walk_retire_main[retire_walker];
  assign retire_proposal = walk_retire_proposal[retire_walker];
  assign cursor_wdata = walk_retire_cursor[retire_walker];

  always_comb begin
    resume_wdata.prev_occupied = walk_retire_prev_occ[retire_walker];
    resume_wdata.walk = walk_retire_walk[retire_walker];
    resume_wdata.t = retire_t[FIX_W] ? TMax : retire_t[FIX_W-1:0];
    retire_seg_end.slot = retire_slot;
    retire_seg_end.proposal = retire_proposal;
    retire_seg_end.count = retire_count;
    retire_seg_end.next_t = retire_main ? cursor_wdata.t : resume_wdata.t;
    retire_seg_end.ended = !retire_main
        && (walk_retire_ended[retire_walker] || (retire_count == '0));
    retire_seg_end.done = retire_main && walk_retire_done[retire_walker];
    retire_seg_end.contact = walk_retire_contact[retire_walker];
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

  // walkers
  for (genvar walker = 0; walker < NumWalkers; walker++) begin : g_walker
    assign walk_load[walker] = load_valid_q && (load_walker_q == WalkerW'(walker));

    ftb_marcher_walk #(
        .NumThreads(NumThreads),
        .QueueDepth(QueueDepth),
        .RecipW    (RecipW),
        .RecipExp  (RecipExp)
    ) u_walk (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .dt_i             (dt_i),
        .recip_i          (recip_i),
        .contact_i        (contact_i),
        .prop_p_i         (prop_p_i),
        .slot_dead_i      (slot_dead_i),
        .occ_wr_valid_i   (occ_wr_valid_i),
        .occ_wr_i         (occ_wr_i),
        .free_o           (walk_free[walker]),
        .alloc_i          (walk_alloc[walker]),
        .load_valid_i     (walk_load[walker]),
        .load_thread_i    (load_thread_q),
        .load_slot_i      (load_slot_q),
        .load_len_i       (load_len_q),
        .load_t_i         (load_t_q),
        .load_prev_occ_i  (load_prev_occ_q),
        .load_org_i       (load_org_q),
        .load_dir_i       (load_dir_q),
        .load_bound_i     (load_bound),
        .load_far_i       (load_far_q),
        .load_far_less_i  (load_far_less),
        .load_proposal_i  (load_proposal_q),
        .load_main_i      (load_main_q),
        .load_walk_i      (load_walk_q),
        .load_seen_i      (load_seen_q),
        .load_anchor_i    (load_anchor_q),
        .load_codes_i     (load_codes_q),
        .retire_valid_o   (walk_retire_valid[walker]),
        .retire_ready_i   (walk_retire_ready[walker]),
        .retire_slot_o    (walk_retire_slot[walker]),
        .retire_t_o       (walk_retire_t[walker]),
        .retire_count_o   (walk_retire_count[walker]),
        .retire_ended_o   (walk_retire_ended[walker]),
        .retire_contact_o (walk_retire_contact[walker]),
        .retire_prev_occ_o(walk_retire_prev_occ[walker]),
        .retire_proposal_o(walk_retire_proposal[walker]),
        .retire_main_o    (walk_retire_main[walker]),
        .retire_done_o    (walk_retire_done[walker]),
        .retire_walk_o    (walk_retire_walk[walker]),
        .retire_cursor_o  (walk_retire_cursor[walker]),
        .sample_valid_o   (walk_sample_valid[walker]),
        .sample_ready_i   (walk_sample_ready[walker]),
        .sample_o         (walk_sample[walker]),
        .busy_o           (walk_busy[walker]),
        .perf_point_o     (walk_point[walker]),
        .perf_skip_o      (walk_skip[walker]),
        .perf_credit_o    (walk_credit[walker]),
        .perf_held_o      (walk_held[walker])
    );
  end

  // sample output, taking turns between walkers; a sample shown and not taken stays shown
  logic [WalkerW-1:0] out_walker;
  logic queue_pop;
  sample_t queue_out;

  assign sample_valid_o = walk_sample_valid != '0;
  assign queue_pop = sample_valid_o && sample_ready_i;

  ftb_marcher_turn #(
      .NumWalkers(NumWalkers),
      .Hold      (1'b1)
  ) u_out_turn (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(walk_sample_valid),
      .ready_i  (sample_ready_i),
      .take_i   (queue_pop),
      .pick_o   (out_walker),
      .grant_o  (walk_sample_ready)
  );

  assign queue_out = walk_sample[out_walker];

  always_comb begin
    sample_o.slot  = queue_out.slot;
    sample_o.idx   = queue_out.idx;
    sample_o.head  = queue_out.head;
    sample_o.pos   = queue_out.pos;
    sample_o.t     = queue_out.t;
    sample_o.delta = queue_out.delta;
  end

  assign busy_o = (walk_busy != '0) || seg_end_valid_o;

  // lane counters
  lane_perf_t perf_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perf_q <= '{cycle: LANE_CYCLE_NO_THREAD, points: '0, skips: '0};
    end else begin
      perf_q.points <= LANE_EVENT_W'($countones(walk_point));
      perf_q.skips  <= LANE_EVENT_W'($countones(walk_skip));
      if ((walk_point != '0) || (walk_skip != '0)) begin
        perf_q.cycle <= LANE_CYCLE_ISSUE;
      end else if (walk_credit != '0) begin
        perf_q.cycle <= LANE_CYCLE_CREDIT;
      end else if (walk_held != '0) begin
        perf_q.cycle <= LANE_CYCLE_NO_ELIGIBLE;
      end else begin
        perf_q.cycle <= LANE_CYCLE_NO_THREAD;
      end
    end
  end

  assign perf_o = perf_q;

`ifndef FTB_NO_ASSERT
  logic [RayDepth-1:0] in_flight_q;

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

  // samples of a slot still in the walker queues, raised by the count of its segment end and
  // lowered as they leave, so it may go below zero until the end is out; a segment end can
  // overtake its samples, and it is the ray table's wait for accounting that keeps a slot
  // from being requested while any of them is still here
  logic signed [RayDepth-1:0][CNT_W+1:0] queued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
    end else begin
      for (int addr = 0; addr < RayDepth; addr++) begin
        logic signed [CNT_W+1:0] change;
        change = '0;
        if (retire && (retire_slot[SLOT_W-1:LANE_W] == RayAddrW'(addr))) begin
          change += (CNT_W + 2)'(retire_count);
        end
        if (queue_pop && (sample_o.slot[SLOT_W-1:LANE_W] == RayAddrW'(addr))) begin
          change -= (CNT_W + 2)'(1);
        end
        queued_q[addr] <= queued_q[addr] + change;
      end
    end
  end

  // t order per pass
  logic [RayDepth-1:0][1:0] pass_seen_q;
  logic [RayDepth-1:0][1:0][FIX_W-1:0] pass_t_q;
  logic [RayAddrW-1:0] pop_addr;

  assign pop_addr = sample_o.slot[SLOT_W-1:LANE_W];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_seen_q <= '0;
    end else begin
      if (queue_pop) begin
        pass_seen_q[pop_addr][sample_o.head] <= 1'b1;
        pass_t_q[pop_addr][sample_o.head] <= sample_o.t;
      end
      if (accept && req_i.first) begin
        pass_seen_q[req_addr] <= '0;
      end
    end
  end

  logic pass_after;

  assign pass_after = sample_o.t > pass_t_q[pop_addr][sample_o.head];

  `FTB_ASSERT(pass_t_increasing, queue_pop && pass_seen_q[pop_addr][sample_o.head] |-> pass_after)
  `FTB_ASSERT(req_no_queued_sample, accept |-> queued_q[req_addr] == '0)
  `FTB_ASSERT(req_lane, req_valid_i |-> (32'(req_i.slot[LANE_W-1:0]) == Lane))
  `FTB_ASSERT(req_len_range, req_valid_i |-> (req_i.len != '0) && (32'(req_i.len) <= SEG_MAX))
  `FTB_ASSERT(req_one_per_slot, accept |-> !in_flight_q[req_addr])
  `FTB_ASSERT(req_resume_match,
              fetch_valid_q && !fetch_first_q && !fetch_main_q |-> resume_rdata.t == fetch_t_q)
  `FTB_ASSERT(req_first_proposal, req_valid_i && proposal_i && req_i.first |-> req_i.proposal)
  `FTB_ASSERT(req_proposal_frame, req_valid_i && req_i.proposal |-> proposal_i)
  `FTB_ASSERT(req_code_range,
              fetch_valid_q && fetch_main_q && fetch_main_first_q |-> !fetch_code_high)
  `FTB_ASSERT(seg_end_after_resume, retire |-> seg_fifo_ready)
  `FTB_ASSERT_HS(req_stable, req_valid_i, req_ready_o, req_i)
  `FTB_ASSERT_HS(seg_end_stable, seg_end_valid_o, seg_end_ready_i, seg_end_o)
  `FTB_ASSERT_HS(sample_stable, sample_valid_o, sample_ready_i, sample_o)
  `FTB_ASSERT_KNOWN(req_ready_known, req_ready_o)
  `FTB_ASSERT_KNOWN(seg_end_valid_known, seg_end_valid_o)
  `FTB_ASSERT_KNOWN(sample_valid_known, sample_valid_o)
  `FTB_ASSERT(seg_end_known, seg_end_valid_o |-> !$isunknown(seg_end_o))
  `FTB_ASSERT(occ_write_idle, occ_wr_valid_i |-> !busy_o && !req_valid_i)
  `FTB_COVER(both_walkers_point, walk_point == '1)
  `FTB_COVER(both_walkers_retire, walk_retire_valid == '1)
  `FTB_COVER(both_walkers_sample, walk_sample_valid == '1)
  `FTB_COVER(one_walker_full, (walk_has_free != '0) && (walk_has_free != '1))
`endif

endmodule
