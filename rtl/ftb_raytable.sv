`include "ftb_assert.svh"

module ftb_raytable
  import ftb_pkg::*;
#(
    parameter int unsigned NumSlots = NUM_SLOTS,
    parameter int unsigned NumLanes = NUM_LANES,
    parameter int unsigned NumCtx   = NUM_CTX
) (
    input logic       clk_i,
    input logic       rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    input frame_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // tile contexts
    output logic             ctx_grant_valid_o,
    input  logic             ctx_grant_ready_i,
    output logic [CTX_W-1:0] ctx_grant_o,
    input  logic             ctx_free_valid_i,
    input  logic [CTX_W-1:0] ctx_free_i,

    // rays
    input  logic                 ray_valid_i,
    output logic                 ray_ready_o,
    input  ray_t [NUM_LANES-1:0] ray_i,

    // marcher
    output logic       [NUM_LANES-1:0] march_req_valid_o,
    input  logic       [NUM_LANES-1:0] march_req_ready_i,
    output march_req_t [NUM_LANES-1:0] march_req_o,
    input  logic       [NUM_LANES-1:0] seg_end_valid_i,
    output logic       [NUM_LANES-1:0] seg_end_ready_o,
    input  seg_end_t   [NUM_LANES-1:0] seg_end_i,

    // tag manager
    output logic                    seg_count_valid_o,
    output seg_count_t              seg_count_o,
    input  logic                    seg_done_valid_i,
    input  logic       [SLOT_W-1:0] seg_done_slot_i,

    // compositor
    input  logic                 acc_rd_valid_i,
    input  logic    [SLOT_W-1:0] acc_rd_slot_i,
    output acc_t                 acc_rd_data_o,
    input  logic                 acc_wr_valid_i,
    input  acc_wr_t              acc_wr_i,

    // pixels
    output logic   [NUM_LANES-1:0] const_px_valid_o,
    input  logic   [NUM_LANES-1:0] const_px_ready_i,
    output pixel_t [NUM_LANES-1:0] const_px_o,
    output logic                   fin_px_valid_o,
    input  logic                   fin_px_ready_i,
    output pixel_t                 fin_px_o,

    output logic            slots_idle_o,
    output logic [     2:0] perf_rays_o,
    output logic            perf_segment_o,
    output logic [SLOT_W:0] perf_slots_used_o
);

  localparam int unsigned LaneSlots = NumSlots / NumLanes;
  localparam int unsigned IndexW = $clog2(LaneSlots);
  localparam int unsigned UsedW = $clog2(LaneSlots + 1);
  localparam int unsigned LaneW = $clog2(NumLanes);
  localparam int unsigned SlotW = $clog2(NumSlots);
  // a place for every slot, so that rays whose counts wait at the tag manager never hold
  // back the ending segments of others
  localparam int unsigned FinDepth = NumSlots;
  localparam int unsigned FinCountW = $clog2(FinDepth + 1);

  if (NumLanes != NUM_LANES || NumSlots % NumLanes != 0 || LaneSlots < 2
      || NumCtx > 2 ** CTX_W || SlotW > SLOT_W) begin : g_bad_params
    $error("ftb_raytable: unsupported slot, lane or context count");
  end

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [LaneW-1:0] lane_of(input logic [SLOT_W-1:0] slot);
    return slot[LaneW-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [IndexW-1:0] index_of(input logic [SLOT_W-1:0] slot);
    return IndexW'(slot >> LaneW);
  endfunction

  // tile contexts
  logic [NumCtx-1:0] ctx_busy_q;
  logic offer_valid_q;
  logic [CTX_W-1:0] offer_q;
  logic offer_found;
  logic [CTX_W-1:0] offer_next;
  logic ctx_grant;

  always_comb begin
    offer_found = 1'b0;
    offer_next  = '0;
    for (int c = NumCtx - 1; c >= 0; c--) begin
      if (!ctx_busy_q[c]) begin
        offer_found = 1'b1;
        offer_next  = CTX_W'(c);
      end
    end
  end

  assign ctx_grant = offer_valid_q && ctx_grant_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_busy_q    <= '0;
      offer_valid_q <= 1'b0;
      offer_q       <= '0;
    end else begin
      if (ctx_free_valid_i) begin
        ctx_busy_q[ctx_free_i] <= 1'b0;
      end
      if (ctx_grant) begin
        ctx_busy_q[offer_q] <= 1'b1;
        offer_valid_q <= 1'b0;
      end else if (!offer_valid_q && offer_found) begin
        offer_valid_q <= 1'b1;
        offer_q       <= offer_next;
      end
    end
  end

  assign ctx_grant_valid_o = offer_valid_q;
  assign ctx_grant_o = offer_q;

  // background pixel of a missing ray
  logic [3:0][FP16_W-1:0] bg_rgba_d;
  logic [3:0][FP16_W-1:0] bg_rgba_q;
  logic [2:0][15:0] bg_clamped;

  for (genvar ch = 0; ch < 3; ch++) begin : g_bg
    assign bg_clamped[ch] = (cfg_i.bg[ch] > 16'h8000) ? 16'h8000 : cfg_i.bg[ch];

    ftb_fp16_from_fixed #(
        .InWidth(16),
        .Frac   (15)
    ) u_bg_to_fp16 (
        .x_i(bg_clamped[ch]),
        .y_o(bg_rgba_d[ch])
    );
  end
  assign bg_rgba_d[3] = '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bg_rgba_q <= '0;
    end else begin
      bg_rgba_q <= bg_rgba_d;
    end
  end

  // lanes
  logic [NUM_LANES-1:0] lane_hit_ok;
  logic [NUM_LANES-1:0] lane_miss_ok;
  logic [NUM_LANES-1:0] lane_take;
  logic [NUM_LANES-1:0][IndexW-1:0] alloc_index;
  logic [NUM_LANES-1:0] count_valid;
  logic [NUM_LANES-1:0] count_ready;
  logic [NUM_LANES-1:0][IndexW-1:0] count_index;
  logic [NUM_LANES-1:0][CNT_W-1:0] count_value;
  logic [NUM_LANES-1:0] count_stop;
  logic [NUM_LANES-1:0] done_valid;
  logic [NUM_LANES-1:0] done_stop;
  logic [NUM_LANES-1:0] done_fin;
  logic [NUM_LANES-1:0] done_term;
  logic [NUM_LANES-1:0] done_free;
  logic [NUM_LANES-1:0] term_read;
  logic [NUM_LANES-1:0] term_read_free;
  logic [NUM_LANES-1:0] free_valid;
  logic [NUM_LANES-1:0][IndexW-1:0] free_index;
  logic [NUM_LANES-1:0] free_push_q;
  logic [NUM_LANES-1:0][IndexW-1:0] free_push_index_q;
  logic [NUM_LANES-1:0] rd_valid;
  logic [NUM_LANES-1:0][IndexW-1:0] rd_index;
  acc_t [NUM_LANES-1:0] rd_acc;
  logic [NUM_LANES-1:0][CTX_W-1:0] rd_ctx;
  logic [NUM_LANES-1:0][PIX_W-1:0] rd_pix;
  logic [NUM_LANES-1:0] wr_valid;
  logic [NUM_LANES-1:0] lane_idle;
  logic [NUM_LANES-1:0][UsedW-1:0] lane_allocated;
  logic admit;

  logic done_valid_q;
  logic [SLOT_W-1:0] done_slot_q;
  logic fin_issue;
  logic fin_from_term;
  logic [SLOT_W-1:0] fin_head;

  for (genvar k = 0; k < NUM_LANES; k++) begin : g_lane_take
    assign lane_take[k] = (ray_i[k].hit && !ray_i[k].outside) ? lane_hit_ok[k] : lane_miss_ok[k];

    `FTB_ASSERT_HS(seg_end_in_hs, seg_end_valid_i[k], seg_end_ready_o[k], seg_end_i[k])
  end

  assign ray_ready_o = &lane_take;
  assign admit = ray_valid_i && ray_ready_o;

  for (genvar k = 0; k < NUM_LANES; k++) begin : g_lane
    assign done_valid[k] = done_valid_q && (lane_of(done_slot_q) == LaneW'(k));
    assign wr_valid[k]   = acc_wr_valid_i && (lane_of(acc_wr_i.slot) == LaneW'(k));
    assign term_read[k]  = fin_issue && fin_from_term && (lane_of(fin_head) == LaneW'(k));

    // a slot returns at its finalize read, or for a terminated ray at the later of that read
    // and the accounting of its last segment
    always_comb begin
      if (done_free[k]) begin
        free_valid[k] = 1'b1;
        free_index[k] = index_of(done_slot_q);
      end else begin
        free_valid[k] = fin_issue && (lane_of(fin_head) == LaneW'(k)) &&
            (!fin_from_term || term_read_free[k]);
        free_index[k] = index_of(fin_head);
      end
    end

    // the compositor owns the bank port, finalize reads take the idle ones
    always_comb begin
      if (acc_rd_valid_i && lane_of(acc_rd_slot_i) == LaneW'(k)) begin
        rd_valid[k] = 1'b1;
        rd_index[k] = index_of(acc_rd_slot_i);
      end else begin
        rd_valid[k] = fin_issue && (lane_of(fin_head) == LaneW'(k));
        rd_index[k] = index_of(fin_head);
      end
    end

    ftb_raytable_lane #(
        .LaneSlots(LaneSlots),
        .Lane     (k),
        .NumLanes (NumLanes)
    ) u_lane (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .seg_table_i      (cfg_i.seg_table),
        .bg_rgba_i        (bg_rgba_q),
        .proposal_i       (cfg_i.proposal),
        .wmin_i           (cfg_i.wmin),
        .admit_i          (admit),
        .ray_i            (ray_i[k]),
        .hit_ok_o         (lane_hit_ok[k]),
        .miss_ok_o        (lane_miss_ok[k]),
        .alloc_index_o    (alloc_index[k]),
        .march_req_valid_o(march_req_valid_o[k]),
        .march_req_ready_i(march_req_ready_i[k]),
        .march_req_o      (march_req_o[k]),
        .seg_end_valid_i  (seg_end_valid_i[k]),
        .seg_end_ready_o  (seg_end_ready_o[k]),
        .seg_end_i        (seg_end_i[k]),
        .count_valid_o    (count_valid[k]),
        .count_ready_i    (count_ready[k]),
        .count_index_o    (count_index[k]),
        .count_o          (count_value[k]),
        .count_stop_o     (count_stop[k]),
        .done_valid_i     (done_valid[k]),
        .done_index_i     (index_of(done_slot_q)),
        .done_stop_o      (done_stop[k]),
        .done_fin_o       (done_fin[k]),
        .done_term_o      (done_term[k]),
        .done_free_o      (done_free[k]),
        .term_read_i      (term_read[k]),
        .term_read_index_i(index_of(fin_head)),
        .term_read_free_o (term_read_free[k]),
        .free_valid_i     (free_push_q[k]),
        .free_index_i     (free_push_index_q[k]),
        .rd_valid_i       (rd_valid[k]),
        .rd_index_i       (rd_index[k]),
        .rd_acc_o         (rd_acc[k]),
        .rd_ctx_o         (rd_ctx[k]),
        .rd_pix_o         (rd_pix[k]),
        .wr_valid_i       (wr_valid[k]),
        .wr_index_i       (index_of(acc_wr_i.slot)),
        .wr_hot_high_i    (acc_wr_i.hot_high[k]),
        .wr_hot_low_i     (acc_wr_i.hot_low[k]),
        .wr_terminate_i   (acc_wr_i.terminate),
        .wr_acc_i         (acc_wr_i.acc),
        .const_px_valid_o (const_px_valid_o[k]),
        .const_px_ready_i (const_px_ready_i[k]),
        .const_px_o       (const_px_o[k]),
        .idle_o           (lane_idle[k]),
        .allocated_o      (lane_allocated[k])
    );
  end

  // freed slots reach the free lists a cycle later, to keep the slot lookups of the
  // accounting and finalize sides out of the list's write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_push_q <= '0;
    end else begin
      free_push_q <= free_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < NUM_LANES; k++) begin
      if (free_valid[k]) begin
        free_push_index_q[k] <= free_index[k];
      end
    end
  end

  // segment counts, round robin over the lanes; a segment that ends its ray
  // reserves a finalize queue entry here because seg_done cannot be stalled
  logic [LaneW-1:0] count_rr_q;
  logic [FinCountW-1:0] fin_reserved_q;
  logic [FinCountW-1:0] fin_count;
  logic fin_room;
  logic [NUM_LANES-1:0] count_eligible;
  logic count_pick;
  logic [LaneW-1:0] count_lane;
  logic seg_count_valid_q;
  seg_count_t seg_count_q;
  logic fin_push;
  logic fin_reserve;
  logic fin_release;

  assign fin_room = (32'(fin_count) + 32'(fin_reserved_q)) < FinDepth;

  always_comb begin
    count_pick = 1'b0;
    count_lane = '0;
    for (int k = 0; k < NUM_LANES; k++) begin
      count_eligible[k] = count_valid[k] && (!count_stop[k] || fin_room);
    end
    for (int offset = NUM_LANES - 1; offset >= 0; offset--) begin
      if (count_eligible[LaneW'(count_rr_q+LaneW'(offset))]) begin
        count_pick = 1'b1;
        count_lane = LaneW'(count_rr_q + LaneW'(offset));
      end
    end
    count_ready = '0;
    count_ready[count_lane] = count_pick;
  end

  assign fin_reserve = count_pick && count_stop[count_lane];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_rr_q        <= '0;
      seg_count_valid_q <= 1'b0;
      seg_count_q       <= '0;
      fin_reserved_q    <= '0;
    end else begin
      seg_count_valid_q <= count_pick;
      if (count_pick) begin
        count_rr_q        <= count_lane + 1'b1;
        seg_count_q.slot  <= SLOT_W'({count_index[count_lane], count_lane});
        seg_count_q.count <= count_value[count_lane];
      end
      fin_reserved_q <= fin_reserved_q + FinCountW'(fin_reserve) - FinCountW'(fin_release);
    end
  end

  assign seg_count_valid_o = seg_count_valid_q;
  assign seg_count_o = seg_count_q;

  // accounted segments; seg_done follows its seg_count, so the segment end
  // is always recorded by then and the join waits on seg_done alone
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      done_slot_q  <= '0;
    end else begin
      done_valid_q <= seg_done_valid_i;
      if (seg_done_valid_i) begin
        done_slot_q <= seg_done_slot_i;
      end
    end
  end

  // a terminated ray is already queued for finalize, and a ray that takes another segment
  // needs none, so their reservations lapse
  assign fin_release = done_valid_q && done_stop[lane_of(done_slot_q)];
  assign fin_push = done_valid_q && done_fin[lane_of(
      done_slot_q
  )] && !done_term[lane_of(
      done_slot_q
  )];

  // finalize queues; terminated rays wait in their own queue, which holds every slot
  logic fin_valid;
  logic fin_in_ready;
  logic fin_credit;
  logic fin_port_busy;
  logic fin_free_busy;
  logic [SLOT_W-1:0] fin_queue_head;
  logic term_valid;
  logic term_in_ready;
  logic [SLOT_W-1:0] term_head;
  logic [$clog2(NumSlots+1)-1:0] term_count;
  logic term_push;
  logic term_turn_q;

  ftb_fifo #(
      .Width(SLOT_W),
      .Depth(FinDepth)
  ) u_fin_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (fin_push),
      .in_ready_o (fin_in_ready),
      .in_i       (done_slot_q),
      .out_valid_o(fin_valid),
      .out_ready_i(fin_issue && !fin_from_term),
      .out_o      (fin_queue_head),
      .count_o    (fin_count)
  );

  assign term_push = acc_wr_valid_i && acc_wr_i.terminate;

  ftb_fifo #(
      .Width(SLOT_W),
      .Depth(NumSlots)
  ) u_term_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (term_push),
      .in_ready_o (term_in_ready),
      .in_i       (acc_wr_i.slot),
      .out_valid_o(term_valid),
      .out_ready_i(fin_issue && fin_from_term),
      .out_o      (term_head),
      .count_o    (term_count)
  );

  // the two queues take turns when both wait
  assign fin_from_term = term_valid && (!fin_valid || term_turn_q);
  assign fin_head = fin_from_term ? term_head : fin_queue_head;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_turn_q <= 1'b0;
    end else if (fin_issue) begin
      term_turn_q <= !fin_from_term;
    end
  end

  // the read takes the bank port and may return the slot, so it waits while the compositor
  // reads that bank or the accounting side takes a segment of that lane, which may return one
  assign fin_port_busy = acc_rd_valid_i && (lane_of(acc_rd_slot_i) == lane_of(fin_head));
  assign fin_free_busy = done_valid_q && (lane_of(done_slot_q) == lane_of(fin_head));
  assign fin_issue = (fin_valid || term_valid) && fin_credit && !fin_port_busy && !fin_free_busy;

  // accumulator reads, two cycles
  logic comp_read_q;
  logic [LaneW-1:0] comp_lane_q;
  acc_t acc_rd_data_q;
  logic fin_read_q;
  logic [LaneW-1:0] fin_lane_q;
  logic fin_acc_valid_q;
  acc_t fin_acc_q;
  logic [CTX_W-1:0] fin_ctx_q;
  logic [PIX_W-1:0] fin_pix_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      comp_read_q     <= 1'b0;
      comp_lane_q     <= '0;
      fin_read_q      <= 1'b0;
      fin_lane_q      <= '0;
      fin_acc_valid_q <= 1'b0;
    end else begin
      comp_read_q     <= acc_rd_valid_i;
      comp_lane_q     <= lane_of(acc_rd_slot_i);
      fin_read_q      <= fin_issue;
      fin_lane_q      <= lane_of(fin_head);
      fin_acc_valid_q <= fin_read_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (comp_read_q) begin
      acc_rd_data_q <= rd_acc[comp_lane_q];
    end
    if (fin_read_q) begin
      fin_acc_q <= rd_acc[fin_lane_q];
      fin_ctx_q <= rd_ctx[fin_lane_q];
      fin_pix_q <= rd_pix[fin_lane_q];
    end
  end

  assign acc_rd_data_o = acc_rd_data_q;

  // finalize
  logic fin_idle;

  ftb_raytable_finalize u_finalize (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .bg_i         (cfg_i.bg),
      .depth_scale_i(cfg_i.depth_scale),
      .credit_o     (fin_credit),
      .issue_i      (fin_issue),
      .in_valid_i   (fin_acc_valid_q),
      .in_acc_i     (fin_acc_q),
      .in_ctx_i     (fin_ctx_q),
      .in_pix_i     (fin_pix_q),
      .out_valid_o  (fin_px_valid_o),
      .out_ready_i  (fin_px_ready_i),
      .out_o        (fin_px_o),
      .idle_o       (fin_idle)
  );

  // status
  logic slots_idle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slots_idle_q <= 1'b1;
    end else begin
      slots_idle_q <= (&lane_idle) && (fin_count == '0) && (fin_reserved_q == '0) && (term_count == '0)
          && !seg_count_valid_q && !done_valid_q && !fin_read_q && !fin_acc_valid_q
          && fin_idle;
    end
  end

  assign slots_idle_o = slots_idle_q;

  // admitted rays, outside rays left out
  logic [2:0] perf_rays_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perf_rays_q <= '0;
    end else begin
      logic [2:0] rays;
      rays = '0;
      for (int k = 0; k < NUM_LANES; k++) begin
        rays += 3'(admit && !ray_i[k].outside);
      end
      perf_rays_q <= rays;
    end
  end

  assign perf_rays_o = perf_rays_q;

  // slots in use, one segment strobe per segment end as its count goes out
  logic [SLOT_W:0] slots_in_use_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slots_in_use_q <= '0;
    end else begin
      logic [SLOT_W:0] sum;
      sum = '0;
      for (int k = 0; k < NUM_LANES; k++) begin
        sum += (SLOT_W + 1)'(lane_allocated[k]);
      end
      slots_in_use_q <= sum;
    end
  end

  assign perf_segment_o = seg_count_valid_q;
  assign perf_slots_used_o = slots_in_use_q;

  // checks
  `FTB_ASSERT_HS(ctx_grant_hs, ctx_grant_valid_o, ctx_grant_ready_i, ctx_grant_o)
  `FTB_ASSERT_HS(fin_px_hs, fin_px_valid_o, fin_px_ready_i, fin_px_o)
  `FTB_ASSERT_HS(ray_in_hs, ray_valid_i, ray_ready_o, ray_i)
  `FTB_ASSERT(ctx_free_busy, ctx_free_valid_i |-> ctx_busy_q[ctx_free_i])
  `FTB_ASSERT(ctx_offer_free, offer_valid_q |-> !ctx_busy_q[offer_q])
  `FTB_ASSERT(fin_queue_room, fin_push |-> fin_in_ready)
  `FTB_ASSERT(fin_reserve_held, fin_release |-> fin_reserved_q != '0)
  `FTB_ASSERT(term_queue_room, term_push |-> term_in_ready)
  `FTB_ASSERT(seg_done_in_range, seg_done_valid_i |-> 32'(seg_done_slot_i) < NumSlots)
  `FTB_ASSERT(acc_rd_in_range, acc_rd_valid_i |-> 32'(acc_rd_slot_i) < NumSlots)
  `FTB_ASSERT(acc_wr_in_range, acc_wr_valid_i |-> 32'(acc_wr_i.slot) < NumSlots)
  `FTB_ASSERT_KNOWN(ray_ready_known, ray_ready_o)
  `FTB_ASSERT_KNOWN(seg_count_valid_known, seg_count_valid_o)
  `FTB_ASSERT_KNOWN(fin_px_valid_known, fin_px_valid_o)
  `FTB_COVER(cover_admit, admit)
  `FTB_COVER(cover_fin_port_busy, fin_valid && fin_credit && fin_port_busy)
  `FTB_COVER(cover_forward, acc_rd_valid_i && acc_wr_valid_i && acc_rd_slot_i == acc_wr_i.slot)

`ifndef FTB_NO_ASSERT
  // slot ownership, kept for the checks only
  logic [NumSlots-1:0] allocated_q;
  logic [NumSlots-1:0] outstanding_q;
  logic [NumSlots-1:0] marching_q;
  logic [NUM_LANES-1:0] admit_hit;
  logic [NUM_LANES-1:0][SLOT_W-1:0] admit_slot;
  logic [NUM_LANES-1:0][UsedW-1:0] allocated_sum;
  logic seg_open;

  for (genvar k = 0; k < NUM_LANES; k++) begin : g_shadow
    assign admit_hit[k]  = admit && ray_i[k].hit && !ray_i[k].outside;
    assign admit_slot[k] = SLOT_W'({alloc_index[k], LaneW'(k)});
  end

  always_comb begin
    allocated_sum = '0;
    for (int s = 0; s < NumSlots; s++) begin
      allocated_sum[s%NUM_LANES] += UsedW'(allocated_q[s]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      allocated_q   <= '0;
      outstanding_q <= '0;
      marching_q    <= '0;
    end else begin
      for (int k = 0; k < NUM_LANES; k++) begin
        if (seg_end_valid_i[k] && seg_end_ready_o[k]) begin
          marching_q[SlotW'(seg_end_i[k].slot)] <= 1'b0;
        end
        if (march_req_valid_o[k] && march_req_ready_i[k]) begin
          marching_q[SlotW'(march_req_o[k].slot)] <= 1'b1;
        end
      end
      for (int k = 0; k < NUM_LANES; k++) begin
        if (admit_hit[k]) begin
          allocated_q[SlotW'(admit_slot[k])] <= 1'b1;
        end
      end
      for (int k = 0; k < NUM_LANES; k++) begin
        if (free_push_q[k]) begin
          allocated_q[SlotW'({free_push_index_q[k], LaneW'(k)})] <= 1'b0;
        end
      end
      if (seg_count_valid_o) begin
        outstanding_q[SlotW'(seg_count_o.slot)] <= 1'b1;
      end
      if (seg_done_valid_i) begin
        outstanding_q[SlotW'(seg_done_slot_i)] <= 1'b0;
      end
    end
  end

  assign seg_open = outstanding_q[SlotW'(seg_done_slot_i)]
      || (seg_count_valid_o && seg_count_o.slot == seg_done_slot_i);

  for (genvar k = 0; k < NUM_LANES; k++) begin : g_admit_checks
    `FTB_ASSERT(admit_free_slot, admit_hit[k] |-> !allocated_q[SlotW'(admit_slot[k])])
    `FTB_ASSERT(free_list_count, lane_allocated[k] == allocated_sum[k])
  end

  `FTB_ASSERT(free_allocated, fin_issue |-> allocated_q[SlotW'(fin_head)])
  for (genvar k = 0; k < NUM_LANES; k++) begin : g_free_checks
    // no segment end, accounting or finalize read is outstanding for a returned slot
    `FTB_ASSERT(free_settled,
                free_valid[k] |-> !marching_q[SlotW'({free_index[k], LaneW'(k)})]
                && !outstanding_q[SlotW'({free_index[k], LaneW'(k)})])
  end
  `FTB_ASSERT(seg_done_outstanding, seg_done_valid_i |-> seg_open)
  `FTB_ASSERT(acc_rd_allocated, acc_rd_valid_i |-> allocated_q[SlotW'(acc_rd_slot_i)])
  `FTB_ASSERT(acc_wr_allocated, acc_wr_valid_i |-> allocated_q[SlotW'(acc_wr_i.slot)])
  for (genvar k = 0; k < NUM_LANES; k++) begin : g_seg_end_checks
    `FTB_ASSERT(seg_end_allocated, seg_end_valid_i[k] |-> allocated_q[SlotW'(seg_end_i[k].slot)])
  end

  // slot groups of the accumulator write
  localparam int unsigned WrHighW = $clog2(WR_HIGH_N);
  localparam int unsigned WrLowW = $clog2(WR_LOW_N);
  logic [NUM_LANES-1:0][WR_HIGH_N-1:0] wr_high_expected;
  logic [NUM_LANES-1:0][WR_LOW_N-1:0] wr_low_expected;
  logic [LaneW-1:0] wr_lane;
  logic [IndexW-1:0] wr_index;

  assign wr_lane  = lane_of(acc_wr_i.slot);
  assign wr_index = index_of(acc_wr_i.slot);

  always_comb begin
    wr_high_expected = '0;
    wr_low_expected  = '0;
    if (acc_wr_valid_i) begin
      wr_high_expected[wr_lane][WrHighW'(32'(wr_index)/WR_LOW_N)] = 1'b1;
      wr_low_expected[wr_lane][WrLowW'(32'(wr_index)%WR_LOW_N)]   = 1'b1;
    end
  end

  `FTB_ASSERT(acc_wr_groups,
              acc_wr_i.hot_high == wr_high_expected && acc_wr_i.hot_low == wr_low_expected)
`endif

endmodule
