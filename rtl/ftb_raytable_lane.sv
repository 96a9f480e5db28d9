`include "ftb_assert.svh"

module ftb_raytable_lane
  import ftb_pkg::*;
#(
    parameter int unsigned LaneSlots = NUM_SLOTS / NUM_LANES,
    parameter int unsigned Lane = 0,
    parameter int unsigned NumLanes = NUM_LANES,
    localparam int unsigned IndexW = $clog2(LaneSlots),
    localparam int unsigned UsedW = $clog2(LaneSlots + 1)
) (
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic [SEG_TABLE_ENTRIES-1:0][       3:0] seg_table_i,
    input logic [                  3:0][FP16_W-1:0] bg_rgba_i,
    input logic                                     proposal_i,
    input logic [           WMIN_W-1:0]             wmin_i,

    // admission
    input  logic              admit_i,
    input  ray_t              ray_i,
    output logic              hit_ok_o,
    output logic              miss_ok_o,
    output logic [IndexW-1:0] alloc_index_o,

    // march requests and segment ends
    output logic       march_req_valid_o,
    input  logic       march_req_ready_i,
    output march_req_t march_req_o,
    input  logic       seg_end_valid_i,
    output logic       seg_end_ready_o,
    input  seg_end_t   seg_end_i,

    // segment count towards the arbiter
    output logic              count_valid_o,
    input  logic              count_ready_i,
    output logic [IndexW-1:0] count_index_o,
    output logic [ CNT_W-1:0] count_o,
    output logic              count_stop_o,

    // accounted segment
    input  logic              done_valid_i,
    input  logic [IndexW-1:0] done_index_i,
    output logic              done_stop_o,
    output logic              done_fin_o,
    output logic              done_term_o,
    output logic              done_free_o,

    // finalize reads of terminated rays
    input  logic              term_read_i,
    input  logic [IndexW-1:0] term_read_index_i,
    output logic              term_read_free_o,

    // slot return
    input logic              free_valid_i,
    input logic [IndexW-1:0] free_index_i,

    // accumulator bank
    input  logic                 rd_valid_i,
    input  logic [   IndexW-1:0] rd_index_i,
    output acc_t                 rd_acc_o,
    output logic [    CTX_W-1:0] rd_ctx_o,
    output logic [    PIX_W-1:0] rd_pix_o,
    input  logic                 wr_valid_i,
    input  logic [   IndexW-1:0] wr_index_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [WR_HIGH_N-1:0] wr_hot_high_i,
    input  logic [ WR_LOW_N-1:0] wr_hot_low_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 wr_terminate_i,
    input  acc_t                 wr_acc_i,

    // constant pixels of missing rays
    output logic   const_px_valid_o,
    input  logic   const_px_ready_i,
    output pixel_t const_px_o,

    output logic             idle_o,
    output logic [UsedW-1:0] allocated_o
);

  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned SegFifoDepth = 2;
  localparam int unsigned ConstFifoDepth = 2;
  localparam int unsigned MetaW = CTX_W + PIX_W;
  localparam int unsigned LaneW = $clog2(NumLanes);
  localparam int unsigned CountEntryW = IndexW + CNT_W + 1;

  localparam logic [FIX_W-1:0] Band0Floor = 24'h60_0000;
  localparam logic [FIX_W-1:0] Band1Floor = 24'h40_0000;
  localparam logic [FIX_W-1:0] Band2Floor = 24'h20_0000;

  function automatic logic [CNT_W-1:0] seg_length(input logic [3:0] entry);
    if (entry >= 4'd1 && entry <= 4'(SEG_MAX)) begin
      return CNT_W'(entry);
    end
    return CNT_W'(SEG_MAX);
  endfunction

  function automatic logic [1:0] trans_band(input logic [FIX_W-1:0] trans);
    if (trans >= Band0Floor) begin
      return 2'd0;
    end else if (trans >= Band1Floor) begin
      return 2'd1;
    end else if (trans >= Band2Floor) begin
      return 2'd2;
    end
    return 2'd3;
  endfunction

  function automatic logic [1:0] next_since(input logic [1:0] since, input logic contact);
    if (contact) begin
      return 2'd0;
    end
    return (since == 2'(SEG_SINCE_MAX)) ? since : since + 1'b1;
  endfunction

  function automatic logic [SLOT_W-1:0] global_slot(input logic [IndexW-1:0] index);
    return SLOT_W'({index, LaneW'(Lane)});
  endfunction

  // free list
  logic [UsedW-1:0] used_q;
  logic never_used_left;
  logic free_out_valid;
  logic [IndexW-1:0] free_out;
  logic [UsedW-1:0] free_count;
  logic free_in_ready;
  logic slot_available;
  logic traced;
  logic admit_hit;
  logic admit_miss;

  assign never_used_left = 32'(used_q) < LaneSlots;
  assign slot_available = never_used_left || free_out_valid;
  assign alloc_index_o = never_used_left ? IndexW'(used_q) : free_out;
  // an outside ray takes the constant path whatever its hit flag
  assign traced = ray_i.hit && !ray_i.outside;
  assign admit_hit = admit_i && traced;
  assign admit_miss = admit_i && !traced;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
    end else if (admit_hit && never_used_left) begin
      used_q <= used_q + 1'b1;
    end
  end

  ftb_fifo #(
      .Width(IndexW),
      .Depth(LaneSlots)
  ) u_free_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (free_valid_i),
      .in_ready_o (free_in_ready),
      .in_i       (free_index_i),
      .out_valid_o(free_out_valid),
      .out_ready_i(admit_hit && !never_used_left),
      .out_o      (free_out),
      .count_o    (free_count)
  );

  assign allocated_o = used_q - free_count;

  // per-slot state; band_q and since_q serve main segments and every segment without proposals
  logic [LaneSlots-1:0] fresh_q;
  logic [LaneSlots-1:0][1:0] band_q;
  logic [LaneSlots-1:0][1:0] since_q;
  logic [LaneSlots-1:0][1:0] band_p_q;
  logic [LaneSlots-1:0][1:0] since_p_q;
  logic [LaneSlots-1:0] stop_q;
  logic [LaneSlots-1:0] pass_q;
  logic [LaneSlots-1:0] main_first_q;
  logic [LaneSlots-1:0] prop_end_q;
  logic [LaneSlots-1:0] codes_any_q;
  logic [LaneSlots-1:0] trans_p_low_q;
  logic [LaneSlots-1:0] main_done_q;
  logic [LaneSlots-1:0] wr_hit;
  logic [FIX_W-1:0] wmin_fix;
  logic seg_end_take;
  logic seg_stop;
  logic seg_reserve;
  logic [IndexW-1:0] seg_end_index;
  logic cont_push;
  logic cont_pass;
  logic cont_main_first;

  assign wmin_fix = FIX_W'(wmin_i) << WMIN_SHIFT;
  assign seg_stop = seg_end_i.ended || (seg_end_i.count == '0);
  assign seg_end_index = IndexW'(seg_end_i.slot >> LaneW);

  // written slot, one bit of each group
  for (genvar i = 0; i < LaneSlots; i++) begin : g_wr_hit
    assign wr_hit[i] = wr_hot_high_i[i/WR_LOW_N] && wr_hot_low_i[i%WR_LOW_N];
  end

  // a finalize entry is reserved for every segment whose end may finalize the ray; with
  // proposals that is every proposal segment, because T_P and the codes may come later
  always_comb begin
    if (!proposal_i) begin
      seg_reserve = seg_stop;
    end else if (seg_end_i.proposal) begin
      seg_reserve = 1'b1;
    end else begin
      seg_reserve = seg_end_i.done;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q       <= '0;
      band_q        <= '0;
      since_q       <= '0;
      band_p_q      <= '0;
      since_p_q     <= '0;
      stop_q        <= '0;
      pass_q        <= '0;
      main_first_q  <= '0;
      prop_end_q    <= '0;
      codes_any_q   <= '0;
      trans_p_low_q <= '0;
      main_done_q   <= '0;
    end else begin
      for (int i = 0; i < LaneSlots; i++) begin
        if (wr_hit[i]) begin
          fresh_q[i]       <= 1'b0;
          band_q[i]        <= trans_band(wr_acc_i.trans);
          band_p_q[i]      <= trans_band(wr_acc_i.trans_p);
          codes_any_q[i]   <= wr_acc_i.counts != '0;
          trans_p_low_q[i] <= wr_acc_i.trans_p < wmin_fix;
        end
      end
      if (admit_hit) begin
        fresh_q[alloc_index_o]       <= 1'b1;
        band_q[alloc_index_o]        <= 2'd0;
        since_q[alloc_index_o]       <= 2'(SEG_SINCE_MAX);
        band_p_q[alloc_index_o]      <= 2'd0;
        since_p_q[alloc_index_o]     <= 2'(SEG_SINCE_MAX);
        pass_q[alloc_index_o]        <= proposal_i;
        main_first_q[alloc_index_o]  <= 1'b0;
        prop_end_q[alloc_index_o]    <= 1'b0;
        codes_any_q[alloc_index_o]   <= 1'b0;
        trans_p_low_q[alloc_index_o] <= 1'b0;
        main_done_q[alloc_index_o]   <= 1'b0;
      end
      if (seg_end_take) begin
        stop_q[seg_end_index] <= seg_reserve;
        if (seg_end_i.proposal) begin
          since_p_q[seg_end_index]  <= next_since(since_p_q[seg_end_index], seg_end_i.contact);
          prop_end_q[seg_end_index] <= seg_stop;
          // no hand-back follows a proposal segment of no samples
          if (seg_end_i.count == '0) begin
            codes_any_q[seg_end_index] <= 1'b0;
          end
        end else begin
          since_q[seg_end_index]     <= next_since(since_q[seg_end_index], seg_end_i.contact);
          main_done_q[seg_end_index] <= seg_end_i.done;
        end
      end
      if (cont_push) begin
        pass_q[done_index_i]       <= cont_pass;
        main_first_q[done_index_i] <= cont_main_first;
      end
    end
  end

  // termination; a terminated slot waits for the accounting of its open segment and for
  // its finalize read, in either order, and is freed by whichever comes second
  logic [LaneSlots-1:0] term_q;
  logic [LaneSlots-1:0] accounted_q;
  logic [LaneSlots-1:0] term_read_q;
  logic same_cycle_done;

  assign done_term_o = term_q[done_index_i];
  assign done_free_o = done_valid_i && term_q[done_index_i] && term_read_q[done_index_i];
  assign same_cycle_done = done_valid_i && (done_index_i == term_read_index_i);
  assign term_read_free_o = accounted_q[term_read_index_i] || same_cycle_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_q      <= '0;
      accounted_q <= '0;
      term_read_q <= '0;
    end else begin
      for (int i = 0; i < LaneSlots; i++) begin
        if (wr_hit[i] && wr_terminate_i) begin
          term_q[i] <= 1'b1;
        end
      end
      if (done_valid_i && term_q[done_index_i]) begin
        accounted_q[done_index_i] <= 1'b1;
      end
      if (term_read_i) begin
        term_read_q[term_read_index_i] <= 1'b1;
      end
      if (admit_hit) begin
        term_q[alloc_index_o]      <= 1'b0;
        accounted_q[alloc_index_o] <= 1'b0;
        term_read_q[alloc_index_o] <= 1'b0;
      end
    end
  end

  // segment ends, queued for the count arbiter
  logic seg_fifo_ready;
  logic [CountEntryW-1:0] seg_fifo_out;

  assign seg_end_ready_o = seg_fifo_ready;
  assign seg_end_take = seg_end_valid_i && seg_fifo_ready;

  ftb_fifo #(
      .Width(CountEntryW),
      .Depth(SegFifoDepth)
  ) u_seg_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (seg_end_valid_i),
      .in_ready_o (seg_fifo_ready),
      .in_i       ({seg_end_index, seg_end_i.count, seg_reserve}),
      .out_valid_o(count_valid_o),
      .out_ready_i(count_ready_i),
      .out_o      (seg_fifo_out),
      .count_o    ()
  );

  assign {count_index_o, count_o, count_stop_o} = seg_fifo_out;

  // next segment start per slot
  logic cont_take;
  logic [IndexW-1:0] cont_index;
  logic [FIX_W-1:0] next_t_rdata;

  ftb_ram_1r1w #(
      .Depth(LaneSlots),
      .Width(FIX_W)
  ) u_next_t_ram (
      .clk_i  (clk_i),
      .re_i   (cont_take),
      .raddr_i(cont_index),
      .rdata_o(next_t_rdata),
      .we_i   (seg_end_take && (seg_end_i.proposal || !proposal_i)),
      .waddr_i(seg_end_index),
      .wdata_i(seg_end_i.next_t)
  );

  // accounted segments: the next segment of the slot, or its finalize; every slot holds at
  // most one entry
  logic cont_valid;
  logic cont_in_ready;
  logic [UsedW-1:0] cont_count;
  logic done_pass;
  logic done_main_next;
  logic done_prop_left;

  assign done_pass      = pass_q[done_index_i];
  assign done_main_next = codes_any_q[done_index_i];
  assign done_prop_left = !prop_end_q[done_index_i] && !trans_p_low_q[done_index_i];

  always_comb begin
    cont_pass       = 1'b0;
    cont_main_first = 1'b0;
    done_fin_o      = stop_q[done_index_i];
    if (proposal_i) begin
      if (done_pass) begin
        cont_pass       = !done_main_next;
        cont_main_first = done_main_next;
        done_fin_o      = !done_main_next && !done_prop_left;
      end else begin
        cont_pass  = main_done_q[done_index_i];
        done_fin_o = main_done_q[done_index_i] && !done_prop_left;
      end
    end
  end

  assign done_stop_o = stop_q[done_index_i];
  assign cont_push   = done_valid_i && !done_fin_o && !done_term_o;

  ftb_fifo #(
      .Width(IndexW),
      .Depth(LaneSlots)
  ) u_cont_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cont_push),
      .in_ready_o (cont_in_ready),
      .in_i       (done_index_i),
      .out_valid_o(cont_valid),
      .out_ready_i(cont_take),
      .out_o      (cont_index),
      .count_o    (cont_count)
  );

  // first segments of admitted rays, one entry per slot so that a free slot always has room
  typedef struct packed {
    logic [IndexW-1:0] index;
    logic [FIX_W-1:0]  t_near;
    geom_t             geom;
  } first_req_t;

  first_req_t first_in;
  first_req_t first_head;
  logic first_valid;
  logic first_in_ready;
  logic first_take;
  logic [UsedW-1:0] first_count;

  assign first_in = '{index: alloc_index_o, t_near: ray_i.t_near, geom: ray_i.geom};

  ftb_fifo #(
      .Width($bits(first_req_t)),
      .Depth(LaneSlots)
  ) u_first_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (admit_hit),
      .in_ready_o (first_in_ready),
      .in_i       (first_in),
      .out_valid_o(first_valid),
      .out_ready_i(first_take),
      .out_o      (first_head),
      .count_o    (first_count)
  );

  // request stage, continuations ahead of first segments
  logic out_valid;
  logic out_in_ready;
  logic [OutCountW-1:0] out_count;
  logic out_credit;
  logic stage_valid_q;
  logic stage_first_q;
  logic stage_main_q;
  march_req_t stage_q;
  march_req_t stage_req;
  logic [1:0] cont_band;
  logic [1:0] cont_since;
  prop_counts_t counts_rdata;

  // every table entry is limited ahead of the lookup, which keeps the limit off the path from
  // the continuation queue through the slot state
  logic [SEG_TABLE_ENTRIES-1:0][CNT_W-1:0] seg_lengths;

  always_comb begin
    for (int entry = 0; entry < SEG_TABLE_ENTRIES; entry++) begin
      seg_lengths[entry] = seg_length(seg_table_i[entry]);
    end
  end

  assign out_credit = (32'(out_count) + 32'(stage_valid_q)) < OutDepth;
  assign cont_take  = cont_valid && out_credit;
  assign first_take = first_valid && out_credit && !cont_valid;
  assign hit_ok_o   = slot_available;
  assign cont_band  = pass_q[cont_index] ? band_p_q[cont_index] : band_q[cont_index];
  assign cont_since = pass_q[cont_index] ? since_p_q[cont_index] : since_q[cont_index];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      stage_first_q <= 1'b0;
      stage_main_q  <= 1'b0;
    end else begin
      stage_valid_q <= cont_take || first_take;
      stage_first_q <= first_take;
      stage_main_q  <= cont_take && proposal_i && !pass_q[cont_index];
    end
  end

  always_ff @(posedge clk_i) begin
    if (first_take) begin
      stage_q.slot       <= global_slot(first_head.index);
      stage_q.first      <= 1'b1;
      stage_q.proposal   <= proposal_i;
      stage_q.main_first <= 1'b0;
      stage_q.counts     <= '0;
      stage_q.len        <= seg_lengths[SEG_SINCE_MAX];
      stage_q.t_start    <= first_head.t_near;
      stage_q.geom       <= first_head.geom;
    end else if (cont_take) begin
      stage_q.slot       <= global_slot(cont_index);
      stage_q.first      <= 1'b0;
      stage_q.proposal   <= pass_q[cont_index];
      stage_q.main_first <= main_first_q[cont_index];
      stage_q.counts     <= '0;
      stage_q.len        <= seg_lengths[{cont_band, cont_since}];
      stage_q.t_start    <= '0;
      stage_q.geom       <= '0;
    end
  end

  // the next t and the codes come from their RAMs in the stage cycle
  always_comb begin
    stage_req = stage_q;
    if (!stage_first_q && !stage_main_q) begin
      stage_req.t_start = next_t_rdata;
    end
    if (stage_q.main_first) begin
      stage_req.counts = counts_rdata;
    end
  end

  // count codes of each slot's last proposal segment, held until its first main request
  ftb_ram_1r1w #(
      .Depth(LaneSlots),
      .Width($bits(prop_counts_t))
  ) u_counts_ram (
      .clk_i  (clk_i),
      .re_i   (cont_take),
      .raddr_i(cont_index),
      .rdata_o(counts_rdata),
      .we_i   (|(wr_hit & pass_q)),
      .waddr_i(wr_index_i),
      .wdata_i(wr_acc_i.counts)
  );

  ftb_fifo #(
      .Width($bits(march_req_t)),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (stage_valid_q),
      .in_ready_o (out_in_ready),
      .in_i       (stage_req),
      .out_valid_o(out_valid),
      .out_ready_i(march_req_ready_i),
      .out_o      (march_req_o),
      .count_o    (out_count)
  );

  assign march_req_valid_o = out_valid;

  // ray context and pixel
  ftb_ram_1r1w #(
      .Depth(LaneSlots),
      .Width(MetaW)
  ) u_meta_ram (
      .clk_i  (clk_i),
      .re_i   (rd_valid_i),
      .raddr_i(rd_index_i),
      .rdata_o({rd_ctx_o, rd_pix_o}),
      .we_i   (admit_hit),
      .waddr_i(alloc_index_o),
      .wdata_i({ray_i.ctx, ray_i.pix})
  );

  // accumulators; a write in the cycle of a read is registered and matched against the
  // read a cycle later, to keep the compositor's write port off the read decode
  acc_t acc_rdata;
  acc_t fresh_acc;
  acc_t wr_acc_q;
  logic wr_valid_q;
  logic [IndexW-1:0] wr_index_q;
  logic [IndexW-1:0] rd_index_q;
  logic fresh_read_q;
  logic rd_pass_q;
  logic forward;

  always_comb begin
    fresh_acc = '0;
    fresh_acc.trans = ONE_Q1_23;
    fresh_acc.trans_p = ONE_Q1_23;
  end

  ftb_ram_1r1w #(
      .Depth(LaneSlots),
      .Width($bits(acc_t))
  ) u_acc_ram (
      .clk_i  (clk_i),
      .re_i   (rd_valid_i),
      .raddr_i(rd_index_i),
      .rdata_o(acc_rdata),
      .we_i   (wr_valid_i),
      .waddr_i(wr_index_i),
      .wdata_i(wr_acc_i)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q   <= 1'b0;
      fresh_read_q <= 1'b0;
      rd_pass_q    <= 1'b0;
    end else begin
      wr_valid_q <= wr_valid_i;
      if (rd_valid_i) begin
        fresh_read_q <= fresh_q[rd_index_i];
        rd_pass_q    <= pass_q[rd_index_i];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_valid_i) begin
      wr_index_q <= wr_index_i;
      wr_acc_q   <= wr_acc_i;
    end
    if (rd_valid_i) begin
      rd_index_q <= rd_index_i;
    end
  end

  assign forward = wr_valid_q && (wr_index_q == rd_index_q);

  // the pass is not stored with the record but given with every read, forwarded ones included
  always_comb begin
    if (forward) begin
      rd_acc_o = wr_acc_q;
    end else if (fresh_read_q) begin
      rd_acc_o = fresh_acc;
    end else begin
      rd_acc_o = acc_rdata;
    end
    rd_acc_o.proposal = rd_pass_q;
  end

  // constant pixels
  logic const_in_ready;
  logic [$clog2(ConstFifoDepth+1)-1:0] const_count;
  pixel_t const_in;

  always_comb begin
    const_in.ctx = ray_i.ctx;
    const_in.pix = ray_i.pix;
    const_in.outside = ray_i.outside;
    const_in.rgba = bg_rgba_i;
    const_in.depth = '0;
    const_in.hint = '0;
  end

  ftb_fifo #(
      .Width($bits(pixel_t)),
      .Depth(ConstFifoDepth)
  ) u_const_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (admit_miss),
      .in_ready_o (const_in_ready),
      .in_i       (const_in),
      .out_valid_o(const_px_valid_o),
      .out_ready_i(const_px_ready_i),
      .out_o      (const_px_o),
      .count_o    (const_count)
  );

  assign miss_ok_o = const_in_ready;

  assign idle_o = (used_q == free_count) && !count_valid_o && (cont_count == '0)
      && (first_count == '0) && !stage_valid_q && (out_count == '0) && (const_count == '0);

  // checks
  `FTB_ASSERT_HS(march_req_hs, march_req_valid_o, march_req_ready_i, march_req_o)
  `FTB_ASSERT_HS(const_px_hs, const_px_valid_o, const_px_ready_i, const_px_o)
  `FTB_ASSERT(admit_hit_has_slot, admit_hit |-> hit_ok_o)
  `FTB_ASSERT(admit_miss_has_room, admit_miss |-> miss_ok_o)
  `FTB_ASSERT(free_list_room, free_valid_i |-> free_in_ready)
  `FTB_ASSERT(cont_room, cont_push |-> cont_in_ready)
  `FTB_ASSERT(first_room, admit_hit |-> first_in_ready)
  `FTB_ASSERT(first_within_slots, 32'(first_count) <= 32'(used_q) - 32'(free_count))
  `FTB_ASSERT(one_request_a_cycle, !(cont_take && first_take))
  `FTB_ASSERT(stage_room, stage_valid_q |-> out_in_ready)
  `FTB_ASSERT(free_count_bound, free_count <= used_q)
  `FTB_ASSERT(seg_end_in_lane, seg_end_valid_i |-> (32'(seg_end_i.slot) % NumLanes) == Lane)
  `FTB_ASSERT(seg_end_in_range, seg_end_valid_i |-> 32'(seg_end_i.slot) < LaneSlots * NumLanes)
  `FTB_ASSERT(admit_not_written, !(admit_hit && wr_valid_i && wr_index_i == alloc_index_o))
  `FTB_ASSERT(term_once, wr_valid_i && wr_terminate_i |-> !term_q[wr_index_i])
  `FTB_ASSERT(term_no_write, wr_valid_i |-> !term_q[wr_index_i])
  `FTB_ASSERT(term_read_marked,
              term_read_i |-> term_q[term_read_index_i] && !term_read_q[term_read_index_i])
  `FTB_ASSERT(term_done_once, done_valid_i && term_q[done_index_i] |-> !accounted_q[done_index_i])
  `FTB_ASSERT(free_not_twice, !(done_free_o && term_read_i && term_read_free_o))
  `FTB_ASSERT(fin_reserved, done_valid_i && done_fin_o |-> done_stop_o)
  `FTB_ASSERT(seg_end_pass, seg_end_valid_i |-> seg_end_i.proposal == pass_q[seg_end_index])
  `FTB_ASSERT(main_not_ended,
              seg_end_valid_i && proposal_i && !seg_end_i.proposal |-> !seg_end_i.ended)
  `FTB_ASSERT(term_in_main, wr_valid_i && wr_terminate_i |-> !pass_q[wr_index_i])
  `FTB_ASSERT(wr_hit_of_index, wr_hit == (wr_valid_i ? LaneSlots'(1) << wr_index_i : '0))
  `FTB_ASSERT_KNOWN(march_req_valid_known, march_req_valid_o)
  `FTB_ASSERT_KNOWN(const_px_valid_known, const_px_valid_o)

`ifndef FTB_NO_ASSERT
  // pass order per slot, kept for the checks only
  logic [LaneSlots-1:0] check_flight_q;
  logic [LaneSlots-1:0] check_asked_q;
  logic [LaneSlots-1:0] check_last_pass_q;
  logic [LaneSlots-1:0] check_last_done_q;
  logic [LaneSlots-1:0] check_codes_q;
  prop_counts_t [LaneSlots-1:0] check_counts_q;
  logic req_take;
  logic [IndexW-1:0] req_index;
  logic req_order;

  assign req_take  = march_req_valid_o && march_req_ready_i;
  assign req_index = IndexW'(march_req_o.slot >> LaneW);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_flight_q    <= '0;
      check_asked_q     <= '0;
      check_last_pass_q <= '0;
      check_last_done_q <= '0;
      check_codes_q     <= '0;
    end else begin
      if (wr_valid_i && pass_q[wr_index_i]) begin
        check_codes_q[wr_index_i]  <= wr_acc_i.counts != '0;
        check_counts_q[wr_index_i] <= wr_acc_i.counts;
      end
      if (seg_end_take) begin
        check_last_pass_q[seg_end_index] <= seg_end_i.proposal;
        check_last_done_q[seg_end_index] <= seg_end_i.done;
      end
      if (done_valid_i) begin
        check_flight_q[done_index_i] <= 1'b0;
      end
      if (req_take) begin
        check_flight_q[req_index] <= 1'b1;
        check_asked_q[req_index]  <= 1'b1;
        if (march_req_o.proposal) begin
          check_codes_q[req_index] <= 1'b0;
        end
      end
      if (admit_hit) begin
        check_asked_q[alloc_index_o] <= 1'b0;
        check_codes_q[alloc_index_o] <= 1'b0;
      end
    end
  end

  // a proposal segment follows the ray's start, a proposal segment without codes or a main
  // segment that reported done; main segments follow a proposal segment with a code above zero
  always_comb begin
    if (!proposal_i) begin
      req_order = !march_req_o.proposal && !march_req_o.main_first && march_req_o.counts == '0;
    end else if (march_req_o.first) begin
      req_order = march_req_o.proposal && !march_req_o.main_first;
    end else if (march_req_o.proposal) begin
      req_order = !march_req_o.main_first && (check_last_pass_q[req_index]
          ? !check_codes_q[req_index] : check_last_done_q[req_index]);
    end else if (march_req_o.main_first) begin
      req_order = check_last_pass_q[req_index] && check_codes_q[req_index]
          && march_req_o.counts == check_counts_q[req_index];
    end else begin
      req_order = !check_last_pass_q[req_index] && !check_last_done_q[req_index]
          && check_codes_q[req_index];
    end
  end

  `FTB_ASSERT(req_one_in_flight, req_take |-> !check_flight_q[req_index])
  `FTB_ASSERT(req_first_once, req_take |-> march_req_o.first == !check_asked_q[req_index])
  `FTB_ASSERT(req_pass_order, req_take |-> req_order)
`endif

endmodule
