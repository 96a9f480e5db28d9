module ftb_formal_raytable
  import ftb_pkg::*;
#(
    parameter int unsigned NumSlots = 8,
    parameter int unsigned SegMax   = 2
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input frame_cfg_t                 cfg_i,
    input logic                       ctx_grant_ready_i,
    input logic                       ctx_free_valid_i,
    input logic       [    CTX_W-1:0] ctx_free_i,
    input logic                       ray_valid_i,
    input ray_t       [NUM_LANES-1:0] ray_i,
    input logic       [NUM_LANES-1:0] march_req_ready_i,
    input logic       [NUM_LANES-1:0] seg_end_valid_i,
    input seg_end_t   [NUM_LANES-1:0] seg_end_i,
    input logic                       seg_done_valid_i,
    input logic       [   SLOT_W-1:0] seg_done_slot_i,
    input logic                       acc_rd_valid_i,
    input logic       [   SLOT_W-1:0] acc_rd_slot_i,
    input logic                       acc_wr_valid_i,
    input acc_wr_t                    acc_wr_i,
    input logic       [NUM_LANES-1:0] const_px_ready_i,
    input logic                       fin_px_ready_i
);

  localparam int unsigned SlotW = $clog2(NumSlots);
  localparam int unsigned LaneW = $clog2(NUM_LANES);

  // unit under proof
  logic       [NUM_LANES-1:0] march_req_valid;
  march_req_t [NUM_LANES-1:0] march_req;
  logic       [NUM_LANES-1:0] seg_end_ready;
  logic                       seg_count_valid;
  seg_count_t                 seg_count;

  ftb_raytable #(
      .NumSlots(NumSlots)
  ) u_rt (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg_i),
      .ctx_grant_valid_o(),
      .ctx_grant_ready_i(ctx_grant_ready_i),
      .ctx_grant_o      (),
      .ctx_free_valid_i (ctx_free_valid_i),
      .ctx_free_i       (ctx_free_i),
      .ray_valid_i      (ray_valid_i),
      .ray_ready_o      (),
      .ray_i            (ray_i),
      .march_req_valid_o(march_req_valid),
      .march_req_ready_i(march_req_ready_i),
      .march_req_o      (march_req),
      .seg_end_valid_i  (seg_end_valid_i),
      .seg_end_ready_o  (seg_end_ready),
      .seg_end_i        (seg_end_i),
      .seg_count_valid_o(seg_count_valid),
      .seg_count_o      (seg_count),
      .seg_done_valid_i (seg_done_valid_i),
      .seg_done_slot_i  (seg_done_slot_i),
      .acc_rd_valid_i   (acc_rd_valid_i),
      .acc_rd_slot_i    (acc_rd_slot_i),
      .acc_rd_data_o    (),
      .acc_wr_valid_i   (acc_wr_valid_i),
      .acc_wr_i         (acc_wr_i),
      .const_px_valid_o (),
      .const_px_ready_i (const_px_ready_i),
      .const_px_o       (),
      .fin_px_valid_o   (),
      .fin_px_ready_i   (fin_px_ready_i),
      .fin_px_o         (),
      .slots_idle_o     (),
      .perf_rays_o      (),
      .perf_segment_o   (),
      .perf_slots_used_o()
  );

  `include "ftb_formal_reset.svh"

  // slot events, at the ports and at the free list and finalize queue
  logic [NUM_LANES-1:0]            req_take;
  logic [NUM_LANES-1:0][SlotW-1:0] req_slot;
  logic [NUM_LANES-1:0]            end_take;
  logic [NUM_LANES-1:0][SlotW-1:0] end_slot;
  logic [NUM_LANES-1:0]            end_stop;
  logic [NUM_LANES-1:0]            admit_hit;
  logic [NUM_LANES-1:0][SlotW-1:0] admit_slot;
  logic [NUM_LANES-1:0]            free_take;
  logic [NUM_LANES-1:0][SlotW-1:0] free_slot;
  logic                            fin_read;
  logic [    SlotW-1:0]            fin_slot;
  logic [    SlotW-1:0]            count_slot;
  logic [    SlotW-1:0]            done_slot;
  logic [    SlotW-1:0]            rd_slot;
  logic [    SlotW-1:0]            wr_slot;

  for (genvar k = 0; k < NUM_LANES; k++) begin : g_event
    assign req_take[k]   = march_req_valid[k] && march_req_ready_i[k];
    assign req_slot[k]   = SlotW'(march_req[k].slot);
    assign end_take[k]   = seg_end_valid_i[k] && seg_end_ready[k];
    assign end_slot[k]   = SlotW'(seg_end_i[k].slot);
    assign end_stop[k]   = seg_end_i[k].ended || seg_end_i[k].count == '0;
    assign admit_hit[k]  = u_rt.admit && ray_i[k].hit && !ray_i[k].outside;
    assign admit_slot[k] = SlotW'({u_rt.alloc_index[k], LaneW'(k)});
    assign free_take[k]  = u_rt.free_valid[k];
    assign free_slot[k]  = SlotW'({u_rt.free_index[k], LaneW'(k)});
  end

  assign fin_read   = u_rt.fin_issue;
  assign fin_slot   = SlotW'(u_rt.fin_head);
  assign count_slot = SlotW'(seg_count.slot);
  assign done_slot  = SlotW'(seg_done_slot_i);
  assign rd_slot    = SlotW'(acc_rd_slot_i);
  assign wr_slot    = SlotW'(acc_wr_i.slot);

  // per slot: the ray's life from admission to free, its segment at the marcher
  // and the tag manager, and the compositor's hold
  logic [NumSlots-1:0]            alloc_q;
  logic [NumSlots-1:0]            final_q;
  logic [NumSlots-1:0]            asked_q;
  logic [NumSlots-1:0]            term_q;
  logic [NumSlots-1:0]            ended_q;
  logic [NumSlots-1:0]            marching_q;
  logic [NumSlots-1:0][CNT_W-1:0] len_q;
  logic [NumSlots-1:0]            end_seen_q;
  logic [NumSlots-1:0][CNT_W-1:0] end_count_q;
  logic [NumSlots-1:0]            open_q;
  logic [NumSlots-1:0]            counted_q;
  logic [NumSlots-1:0]            held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q     <= '0;
      final_q     <= '0;
      asked_q     <= '0;
      term_q      <= '0;
      ended_q     <= '0;
      marching_q  <= '0;
      len_q       <= '0;
      end_seen_q  <= '0;
      end_count_q <= '0;
      open_q      <= '0;
      counted_q   <= '0;
      held_q      <= '0;
    end else begin
      for (int k = 0; k < NUM_LANES; k++) begin
        if (free_take[k]) begin
          alloc_q[free_slot[k]] <= 1'b0;
        end
      end
      for (int k = 0; k < NUM_LANES; k++) begin
        if (admit_hit[k]) begin
          alloc_q[admit_slot[k]] <= 1'b1;
          final_q[admit_slot[k]] <= 1'b0;
          asked_q[admit_slot[k]] <= 1'b0;
          term_q[admit_slot[k]]  <= 1'b0;
          ended_q[admit_slot[k]] <= 1'b0;
        end
      end
      if (fin_read) begin
        final_q[fin_slot] <= 1'b1;
      end

      if (seg_done_valid_i) begin
        open_q[done_slot]    <= 1'b0;
        counted_q[done_slot] <= 1'b0;
      end
      for (int k = 0; k < NUM_LANES; k++) begin
        if (req_take[k]) begin
          open_q[req_slot[k]]     <= 1'b1;
          marching_q[req_slot[k]] <= 1'b1;
          asked_q[req_slot[k]]    <= 1'b1;
          len_q[req_slot[k]]      <= march_req[k].len;
        end
      end
      for (int k = 0; k < NUM_LANES; k++) begin
        if (end_take[k]) begin
          marching_q[end_slot[k]]  <= 1'b0;
          end_seen_q[end_slot[k]]  <= 1'b1;
          end_count_q[end_slot[k]] <= seg_end_i[k].count;
          if (end_stop[k]) begin
            ended_q[end_slot[k]] <= 1'b1;
          end
        end
      end
      if (seg_count_valid) begin
        end_seen_q[count_slot] <= 1'b0;
        counted_q[count_slot]  <= 1'b1;
      end

      if (acc_wr_valid_i) begin
        held_q[wr_slot] <= 1'b0;
        if (acc_wr_i.terminate) begin
          term_q[wr_slot] <= 1'b1;
        end
      end
      if (acc_rd_valid_i) begin
        held_q[rd_slot] <= 1'b1;
      end
    end
  end

  // frames without proposals only: the helpers below model a ray that ends with the segment
  // that reports its end, which a ray with proposals does not
  always_comb begin
    assume (!cfg_i.proposal);
  end
  for (genvar k = 0; k < NUM_LANES; k++) begin : g_no_proposal
    always_comb begin
      if (seg_end_valid_i[k]) begin
        assume (!seg_end_i[k].proposal && !seg_end_i[k].done);
      end
    end
  end

  // segment table entries of one or two samples, since any other entry means eight
  for (genvar e = 0; e < SEG_TABLE_ENTRIES; e++) begin : g_table
    always_comb begin
      assume (cfg_i.seg_table[e] != '0 && 32'(cfg_i.seg_table[e]) <= SegMax);
    end
  end

  // marcher, which has no proof of its own: one segment end per request taken, in the
  // request's lane, with at most the requested count (end_of_request at the top level)
  for (genvar k = 0; k < NUM_LANES; k++) begin : g_marcher
    always_comb begin
      if (end_take[k]) begin
        assume (32'(seg_end_i[k].slot) < NumSlots && seg_end_i[k].slot[LaneW-1:0] == LaneW'(k));
        assume (marching_q[end_slot[k]] && seg_end_i[k].count <= len_q[end_slot[k]]);
      end
    end
  end

  // tag manager: a segment is accounted only after its count and while the compositor
  // neither holds the slot nor reads it (done_settled, done_unheld), and a pick-up reads
  // a slot whose segment is open and whose ray has not terminated (pick_unheld,
  // pick_of_open, pick_live, and acc_read_of_pick for the read a cycle after the pick)
  always_comb begin
    if (seg_done_valid_i) begin
      assume (32'(seg_done_slot_i) < NumSlots && counted_q[done_slot] && !held_q[done_slot]);
      assume (!(acc_rd_valid_i && rd_slot == done_slot));
    end
    if (acc_rd_valid_i) begin
      assume (32'(acc_rd_slot_i) < NumSlots && open_q[rd_slot] && !held_q[rd_slot]);
      assume (!term_q[rd_slot]);
    end
  end

  // compositor: one write, the hand-back's, for each read (handback_of_held,
  // acc_write_with_handback)
  always_comb begin
    if (acc_wr_valid_i) begin
      assume (32'(acc_wr_i.slot) < NumSlots && held_q[wr_slot]);
    end
  end

  // slot groups of the write, as the compositor registers them
  logic [NUM_LANES-1:0][WR_HIGH_N-1:0] wr_high;
  logic [NUM_LANES-1:0][ WR_LOW_N-1:0] wr_low;

  always_comb begin
    wr_high = '0;
    wr_low  = '0;
    if (acc_wr_valid_i) begin
      wr_high[32'(wr_slot)%NUM_LANES][(32'(wr_slot)/NUM_LANES)/WR_LOW_N] = 1'b1;
      wr_low[32'(wr_slot)%NUM_LANES][(32'(wr_slot)/NUM_LANES)%WR_LOW_N]  = 1'b1;
    end
    assume (acc_wr_i.hot_high == wr_high && acc_wr_i.hot_low == wr_low);
  end

  // each lane's write decode against the slot
  for (genvar k = 0; k < NUM_LANES; k++) begin : g_wr_lane
    for (genvar i = 0; i < NumSlots / NUM_LANES; i++) begin : g_wr_slot
      wr_hit_of_slot :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          u_rt.g_lane[k].u_lane.wr_hit[i] == (acc_wr_valid_i && 32'(wr_slot) == i * NUM_LANES + k));
    end
  end

  // segment requests: one at a time a slot, only for a live ray, and the first one first
  for (genvar k = 0; k < NUM_LANES; k++) begin : g_req
    req_in_lane :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !req_take[k] || (32'(march_req[k].slot) < NumSlots
        && march_req[k].slot[LaneW-1:0] == LaneW'(k)));
    req_closed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !req_take[k] || (!open_q[req_slot[k]] && !marching_q[req_slot[k]]));
    req_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !req_take[k] || (alloc_q[req_slot[k]] && !final_q[req_slot[k]]
        && !term_q[req_slot[k]] && !ended_q[req_slot[k]]));
    req_first :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !req_take[k] || march_req[k].first == !asked_q[req_slot[k]]);
    req_length :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !req_take[k] || (march_req[k].len != '0 && 32'(march_req[k].len) <= SegMax));
  end

  // counts: one a segment, after its end, as the marcher reported it
  count_of_segment :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !seg_count_valid || (32'(seg_count.slot) < NumSlots && open_q[count_slot]
      && end_seen_q[count_slot] && !marching_q[count_slot] && !counted_q[count_slot]
      && seg_count.count == end_count_q[count_slot]));
  count_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !seg_count_valid || 32'(seg_count.count) <= SegMax);

  // allocation, finalize and free
  for (genvar k = 0; k < NUM_LANES; k++) begin : g_life
    admit_unallocated :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !admit_hit[k] || !alloc_q[admit_slot[k]]);
    free_finalized :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !free_take[k] || (alloc_q[free_slot[k]] && (final_q[free_slot[k]]
        || (fin_read && fin_slot == free_slot[k]))));
    free_settled :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !free_take[k] || (!open_q[free_slot[k]] && !marching_q[free_slot[k]]
        && !counted_q[free_slot[k]] && !end_seen_q[free_slot[k]] && !held_q[free_slot[k]]));
  end

  finalize_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !fin_read || (32'(u_rt.fin_head) < NumSlots && alloc_q[fin_slot] && !final_q[fin_slot]));
  finalize_ended :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !fin_read || (!held_q[fin_slot] && (term_q[fin_slot] || (ended_q[fin_slot]
      && !open_q[fin_slot]))));

  // queues that must never be full when written
  for (genvar k = 0; k < NUM_LANES; k++) begin : g_room
    free_list_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !u_rt.g_lane[k].u_lane.free_valid_i || u_rt.g_lane[k].u_lane.free_in_ready);
    cont_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !u_rt.g_lane[k].u_lane.cont_push || u_rt.g_lane[k].u_lane.cont_in_ready);
    first_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !admit_hit[k] || u_rt.g_lane[k].u_lane.first_in_ready);
    stage_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !u_rt.g_lane[k].u_lane.stage_valid_q || u_rt.g_lane[k].u_lane.out_in_ready);
  end

  fin_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !u_rt.fin_push || u_rt.fin_in_ready);
  term_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !u_rt.term_push || u_rt.term_in_ready);
  fin_reserve_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_rt.fin_release || u_rt.fin_reserved_q != '0);

  // reachability: a continuation, a finalize ahead of the accounting, and reuse of a
  // slot after a finalize and after a termination
  logic [NUM_LANES-1:0] reuse;
  logic [NUM_LANES-1:0] reuse_terminated;
  logic [NUM_LANES-1:0] continuation;

  for (genvar k = 0; k < NUM_LANES; k++) begin : g_reach
    assign reuse[k]            = admit_hit[k] && final_q[admit_slot[k]];
    assign reuse_terminated[k] = admit_hit[k] && final_q[admit_slot[k]] && term_q[admit_slot[k]];
    assign continuation[k]     = req_take[k] && !march_req[k].first;
  end

  reach_continuation :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |continuation);
  reach_finalize_early :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fin_read && open_q[fin_slot]);
  reach_reuse :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |reuse);
  reach_reuse_terminated :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |reuse_terminated);


  // helper invariants, which close the induction step

  // queue contents of each lane
  localparam int unsigned LaneSlots = NumSlots / NUM_LANES;
  localparam int unsigned IndexW = $clog2(LaneSlots);

  logic       [NUM_LANES-1:0][          1:0]             free_count;
  logic       [NUM_LANES-1:0][          1:0]             first_count;
  logic       [NUM_LANES-1:0][          1:0]             cont_count;
  logic       [NUM_LANES-1:0][          1:0]             seg_queue_count;
  logic       [NUM_LANES-1:0]                            free_read;
  logic       [NUM_LANES-1:0]                            first_read;
  logic       [NUM_LANES-1:0]                            cont_read;
  logic       [NUM_LANES-1:0]                            seg_read;
  logic       [NUM_LANES-1:0]                            free_write;
  logic       [NUM_LANES-1:0]                            first_write;
  logic       [NUM_LANES-1:0]                            cont_write;
  logic       [NUM_LANES-1:0]                            seg_write;
  logic       [NUM_LANES-1:0][          1:0][IndexW-1:0] free_entry;
  logic       [NUM_LANES-1:0][          1:0][IndexW-1:0] first_entry;
  logic       [NUM_LANES-1:0][          1:0][IndexW-1:0] cont_entry;
  logic       [NUM_LANES-1:0][          1:0][IndexW-1:0] seg_entry_index;
  logic       [NUM_LANES-1:0][          1:0][ CNT_W-1:0] seg_entry_count;
  logic       [NUM_LANES-1:0][          1:0]             seg_entry_stop;
  logic       [NUM_LANES-1:0][          2:0]             out_count;
  logic       [NUM_LANES-1:0][          1:0]             out_read;
  logic       [NUM_LANES-1:0][          1:0]             out_write;
  march_req_t [NUM_LANES-1:0][          3:0]             out_entry;
  logic       [NUM_LANES-1:0]                            stage_valid;
  logic       [NUM_LANES-1:0]                            stage_first;
  march_req_t [NUM_LANES-1:0]                            stage_request;
  logic       [NUM_LANES-1:0][          1:0]             lane_used;
  logic       [NUM_LANES-1:0][LaneSlots-1:0]             lane_term;
  logic       [NUM_LANES-1:0][LaneSlots-1:0]             lane_accounted;
  logic       [NUM_LANES-1:0][LaneSlots-1:0]             lane_term_read;
  logic       [NUM_LANES-1:0][LaneSlots-1:0]             lane_stop;

  for (genvar k = 0; k < NUM_LANES; k++) begin : g_queue_lane
    for (genvar j = 0; j < 2; j++) begin : g_queue_entry
      localparam int unsigned FirstWidth = IndexW + FIX_W + $bits(geom_t);
      logic [FirstWidth-1:0] first_bits;
      assign free_entry[k][j] = u_rt.g_lane[k].u_lane.u_free_fifo.g_flops.mem_q[j];
      assign first_bits = u_rt.g_lane[k].u_lane.u_first_fifo.g_flops.mem_q[j];
      assign first_entry[k][j] = first_bits[FirstWidth-1-:IndexW];
      assign cont_entry[k][j] = u_rt.g_lane[k].u_lane.u_cont_fifo.g_flops.mem_q[j];
      assign {seg_entry_index[k][j], seg_entry_count[k][j], seg_entry_stop[k][j]} = u_rt.g_lane[k].u_lane.u_seg_fifo.g_flops.mem_q[j];
    end
    for (genvar j = 0; j < 4; j++) begin : g_out_entry
      assign out_entry[k][j] = u_rt.g_lane[k].u_lane.u_out_fifo.g_flops.mem_q[j];
    end
    assign free_count[k]      = u_rt.g_lane[k].u_lane.u_free_fifo.g_flops.count_q;
    assign first_count[k]     = u_rt.g_lane[k].u_lane.u_first_fifo.g_flops.count_q;
    assign cont_count[k]      = u_rt.g_lane[k].u_lane.u_cont_fifo.g_flops.count_q;
    assign seg_queue_count[k] = u_rt.g_lane[k].u_lane.u_seg_fifo.g_flops.count_q;
    assign out_count[k]       = u_rt.g_lane[k].u_lane.u_out_fifo.g_flops.count_q;
    assign free_read[k]       = u_rt.g_lane[k].u_lane.u_free_fifo.g_flops.rd_ptr_q;
    assign first_read[k]      = u_rt.g_lane[k].u_lane.u_first_fifo.g_flops.rd_ptr_q;
    assign cont_read[k]       = u_rt.g_lane[k].u_lane.u_cont_fifo.g_flops.rd_ptr_q;
    assign seg_read[k]        = u_rt.g_lane[k].u_lane.u_seg_fifo.g_flops.rd_ptr_q;
    assign out_read[k]        = u_rt.g_lane[k].u_lane.u_out_fifo.g_flops.rd_ptr_q;
    assign free_write[k]      = u_rt.g_lane[k].u_lane.u_free_fifo.g_flops.wr_ptr_q;
    assign first_write[k]     = u_rt.g_lane[k].u_lane.u_first_fifo.g_flops.wr_ptr_q;
    assign cont_write[k]      = u_rt.g_lane[k].u_lane.u_cont_fifo.g_flops.wr_ptr_q;
    assign seg_write[k]       = u_rt.g_lane[k].u_lane.u_seg_fifo.g_flops.wr_ptr_q;
    assign out_write[k]       = u_rt.g_lane[k].u_lane.u_out_fifo.g_flops.wr_ptr_q;
    assign stage_valid[k]     = u_rt.g_lane[k].u_lane.stage_valid_q;
    assign stage_first[k]     = u_rt.g_lane[k].u_lane.stage_first_q;
    assign stage_request[k]   = u_rt.g_lane[k].u_lane.stage_q;
    assign lane_used[k]       = u_rt.g_lane[k].u_lane.used_q;
    assign lane_term[k]       = u_rt.g_lane[k].u_lane.term_q;
    assign lane_accounted[k]  = u_rt.g_lane[k].u_lane.accounted_q;
    assign lane_term_read[k]  = u_rt.g_lane[k].u_lane.term_read_q;
    assign lane_stop[k]       = u_rt.g_lane[k].u_lane.stop_q;
  end

  // finalize and termination queues
  logic [NumSlots-1:0][SlotW-1:0] fin_entry;
  logic [NumSlots-1:0][SlotW-1:0] term_entry;
  logic [SlotW:0] fin_count;
  logic [SlotW:0] term_count;
  logic [SlotW-1:0] fin_read_ptr;
  logic [SlotW-1:0] fin_write_ptr;
  logic [SlotW-1:0] term_read_ptr;
  logic [SlotW-1:0] term_write_ptr;

  for (genvar j = 0; j < NumSlots; j++) begin : g_fin_entry
    assign fin_entry[j]  = SlotW'(u_rt.u_fin_fifo.g_flops.mem_q[j]);
    assign term_entry[j] = SlotW'(u_rt.u_term_fifo.g_flops.mem_q[j]);
  end
  assign fin_count = u_rt.u_fin_fifo.g_flops.count_q;
  assign term_count = u_rt.u_term_fifo.g_flops.count_q;
  assign fin_read_ptr = u_rt.u_fin_fifo.g_flops.rd_ptr_q;
  assign fin_write_ptr = u_rt.u_fin_fifo.g_flops.wr_ptr_q;
  assign term_read_ptr = u_rt.u_term_fifo.g_flops.rd_ptr_q;
  assign term_write_ptr = u_rt.u_term_fifo.g_flops.wr_ptr_q;

  logic       [NumSlots-1:0][3:0] free_copies;
  logic       [NumSlots-1:0][3:0] first_copies;
  logic       [NumSlots-1:0][3:0] out_copies;
  logic       [NumSlots-1:0][3:0] out_first_copies;
  logic       [NumSlots-1:0][3:0] seg_copies;
  logic       [NumSlots-1:0][3:0] cont_copies;
  logic       [NumSlots-1:0][3:0] fin_copies;
  logic       [NumSlots-1:0][3:0] term_copies;
  logic       [NumSlots-1:0]      at_stage;
  logic       [NumSlots-1:0]      at_push;
  logic       [NumSlots-1:0]      at_count;
  logic       [NumSlots-1:0]      at_done;
  logic       [NumSlots-1:0]      seg_count_match;
  logic       [NumSlots-1:0]      seg_stop_match;
  logic                           queues_consistent;
  logic       [   SlotW-1:0]      seg_slot;
  march_req_t                     out_request;
  logic       [         4:0]      reserved_expected;

  // copies of each slot in the queues, and their shape
  always_comb begin
    free_copies = '0;
    first_copies = '0;
    out_copies = '0;
    out_first_copies = '0;
    seg_copies = '0;
    cont_copies = '0;
    fin_copies = '0;
    term_copies = '0;
    at_stage = '0;
    at_push = '0;
    at_count = '0;
    at_done = '0;
    seg_count_match = '1;
    seg_stop_match = '1;
    queues_consistent = 1'b1;
    for (int k = 0; k < NUM_LANES; k++) begin
      queues_consistent &= 32'(lane_used[k]) <= LaneSlots && free_count[k] <= 2 && first_count[k] <= 2
          && cont_count[k] <= 2 && seg_queue_count[k] <= 2 && out_count[k] <= 4 && free_count[k] <= lane_used[k];
      queues_consistent &= free_write[k] == 1'(free_read[k] + free_count[k]) && first_write[k] == 1'(first_read[k] + first_count[k])
          && cont_write[k] == 1'(cont_read[k] + cont_count[k]) && seg_write[k] == 1'(seg_read[k] + seg_queue_count[k])
          && out_write[k] == 2'(out_read[k] + out_count[k]);
      for (int j = 0; j < 2; j++) begin
        if (j < 32'(free_count[k])) begin
          free_copies[SlotW'({free_entry[k][1'(free_read[k]+1'(j))], LaneW'(k)})] += 1;
        end
        if (j < 32'(first_count[k])) begin
          first_copies[SlotW'({first_entry[k][1'(first_read[k]+1'(j))], LaneW'(k)})] += 1;
        end
        if (j < 32'(cont_count[k])) begin
          cont_copies[SlotW'({cont_entry[k][1'(cont_read[k]+1'(j))], LaneW'(k)})] += 1;
        end
        if (j < 32'(seg_queue_count[k])) begin
          seg_slot = SlotW'({seg_entry_index[k][1'(seg_read[k]+1'(j))], LaneW'(k)});
          seg_copies[seg_slot] += 1;
          if (seg_entry_count[k][1'(seg_read[k]+1'(j))] != end_count_q[seg_slot]) begin
            seg_count_match[seg_slot] = 1'b0;
          end
          if (seg_entry_stop[k][1'(seg_read[k]+1'(j))] != ended_q[seg_slot]) begin
            seg_stop_match[seg_slot] = 1'b0;
          end
        end
      end
      for (int j = 0; j < 4; j++) begin
        if (j < 32'(out_count[k])) begin
          out_request = out_entry[k][2'(out_read[k]+2'(j))];
          queues_consistent &= 32'(out_request.slot) < NumSlots
              && out_request.slot[LaneW-1:0] == LaneW'(k) && out_request.len != '0
              && 32'(out_request.len) <= SegMax;
          out_copies[SlotW'(out_request.slot)] += 1;
          if (out_request.first) begin
            out_first_copies[SlotW'(out_request.slot)] += 1;
          end
        end
      end
      if (stage_valid[k]) begin
        queues_consistent &= 32'(stage_request[k].slot) < NumSlots && stage_request[k].slot[LaneW-1:0] == LaneW'(k)
            && stage_request[k].first == stage_first[k] && stage_request[k].len != '0 && 32'(stage_request[k].len) <= SegMax;
        at_stage[SlotW'(stage_request[k].slot)] = 1'b1;
      end
      if (u_rt.free_push_q[k]) begin
        at_push[SlotW'({u_rt.free_push_index_q[k], LaneW'(k)})] = 1'b1;
      end
    end
    queues_consistent &= 32'(fin_count) <= NumSlots && 32'(term_count) <= NumSlots
        && fin_write_ptr == SlotW'(fin_read_ptr + fin_count) && term_write_ptr == SlotW'(term_read_ptr + term_count);
    for (int j = 0; j < NumSlots; j++) begin
      if (j < 32'(fin_count)) begin
        queues_consistent &= 32'(u_rt.u_fin_fifo.g_flops.mem_q[SlotW'(fin_read_ptr + SlotW'(j))]) < NumSlots;
        fin_copies[fin_entry[SlotW'(fin_read_ptr+SlotW'(j))]] += 1;
      end
      if (j < 32'(term_count)) begin
        queues_consistent &= 32'(u_rt.u_term_fifo.g_flops.mem_q[SlotW'(term_read_ptr + SlotW'(j))]) < NumSlots;
        term_copies[term_entry[SlotW'(term_read_ptr+SlotW'(j))]] += 1;
      end
    end
    if (u_rt.seg_count_valid_q) begin
      queues_consistent &= 32'(u_rt.seg_count_q.slot) < NumSlots;
      at_count[SlotW'(u_rt.seg_count_q.slot)] = 1'b1;
    end
    if (u_rt.done_valid_q) begin
      queues_consistent &= 32'(u_rt.done_slot_q) < NumSlots;
      at_done[SlotW'(u_rt.done_slot_q)] = 1'b1;
    end
    reserved_expected = '0;
    for (int s = 0; s < NumSlots; s++) begin
      reserved_expected += 5'((at_count[s] || counted_q[s] || at_done[s]) && ended_q[s]);
    end
    queues_consistent &= 32'(u_rt.fin_reserved_q) == 32'(reserved_expected);
  end

  helper_global :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queues_consistent);

  // each slot's place in the queues against its model
  for (genvar s = 0; s < NumSlots; s++) begin : g_helper
    localparam int unsigned Lane = s % NUM_LANES;
    localparam int unsigned Index = s / NUM_LANES;
    logic used;
    logic active;

    assign used = Index < 32'(lane_used[Lane]);
    assign active = open_q[s] || marching_q[s] || counted_q[s] || end_seen_q[s] || held_q[s]
        || first_copies[s] != 0 || out_copies[s] != 0 || seg_copies[s] != 0 || cont_copies[s] != 0 || fin_copies[s] != 0
        || term_copies[s] != 0 || at_stage[s] || at_count[s] || at_done[s];

    helper_alloc :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        alloc_q[s] == (used && free_copies[s] == 0 && !at_push[s]) && free_copies[s] <= 1
        && !(free_copies[s] != 0 && at_push[s]) && (used || (free_copies[s] == 0 && !at_push[s])));
    helper_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_q[s] || !active);
    helper_single :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        first_copies[s] <= 1 && out_copies[s] <= 1 && seg_copies[s] <= 1 && cont_copies[s] <= 1 && fin_copies[s] <= 1
        && term_copies[s] <= 1);
    helper_unasked :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(alloc_q[s] && !asked_q[s]) || (32'(first_copies[s]) + 32'(at_stage[s]) + 32'(out_copies[s]) == 1
        && !open_q[s] && !marching_q[s] && !term_q[s] && !final_q[s] && !ended_q[s]
        && (!at_stage[s] || stage_first[Lane]) && out_first_copies[s] == out_copies[s]));
    helper_first_only :
    assert property (@(posedge clk_i) disable iff (!rst_ni) first_copies[s] == 0 || !asked_q[s]);
    helper_request :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(at_stage[s] || out_copies[s] != 0 || cont_copies[s] != 0) || (!open_q[s] && !marching_q[s]
        && !term_q[s] && !ended_q[s] && !final_q[s]
        && 32'(at_stage[s]) + 32'(out_copies[s]) + 32'(cont_copies[s]) + 32'(first_copies[s]) == 1
        && (!asked_q[s] || (out_first_copies[s] == 0 && (!at_stage[s] || !stage_first[Lane])))));
    helper_open :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !open_q[s] || (asked_q[s] && (!final_q[s] || term_q[s])
        && 32'(marching_q[s]) + 32'(end_seen_q[s]) + 32'(counted_q[s]) == 1));
    helper_closed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        open_q[s] || (!marching_q[s] && !end_seen_q[s] && !counted_q[s] && !held_q[s]));
    helper_seg :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        end_seen_q[s] == (seg_copies[s] != 0 || at_count[s]) && !(seg_copies[s] != 0 && at_count[s])
        && seg_count_match[s] && seg_stop_match[s]
        && (!at_count[s] || u_rt.seg_count_q.count == end_count_q[s])
        && (!(end_seen_q[s] || counted_q[s]) || 32'(end_count_q[s]) <= SegMax)
        && (!marching_q[s] || (len_q[s] != '0 && 32'(len_q[s]) <= SegMax && !ended_q[s]))
        && (!(end_seen_q[s] || counted_q[s] || at_done[s]) || lane_stop[Lane][Index] == ended_q[s]));
    helper_done :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !at_done[s] || (asked_q[s] && !open_q[s] && !marching_q[s] && !end_seen_q[s]
        && !counted_q[s] && !held_q[s] && cont_copies[s] == 0 && !at_stage[s] && out_copies[s] == 0
        && fin_copies[s] == 0));
    helper_after :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(alloc_q[s] && asked_q[s] && !open_q[s] && !term_q[s] && !final_q[s])
        || (ended_q[s] ? (32'(at_done[s]) + 32'(fin_copies[s]) == 1)
        : (32'(at_done[s]) + 32'(cont_copies[s]) + 32'(at_stage[s]) + 32'(out_copies[s]) == 1)));
    helper_fin :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        fin_copies[s] == 0 || (ended_q[s] && !open_q[s] && !term_q[s] && !final_q[s]));
    helper_term :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !alloc_q[s] || ((lane_term[Lane][Index] == term_q[s]) && (!term_q[s] || asked_q[s])
        && (term_copies[s] != 0) == (term_q[s] && !final_q[s])
        && (lane_term_read[Lane][Index] == (term_q[s] && final_q[s]))
        && (lane_accounted[Lane][Index] == (term_q[s] && !open_q[s] && !at_done[s]))
        && (!final_q[s] || (term_q[s] && (open_q[s] || at_done[s])))));
    helper_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !held_q[s] || (open_q[s] && alloc_q[s] && !term_q[s]));
  end

endmodule
