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
    assign admit_hit[k]  = u_rt.admit && ray_i[k].hit;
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

  // tag manager: a segment is accounted only after its count (done_settled) and while
  // the compositor neither holds the slot nor reads it, and a pick-up reads a slot whose
  // segment is open and whose ray has not terminated (pick_unheld, with the rest checked
  // at the top level by done_counted_unheld and acc_read_live)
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

  // compositor: one write, the hand-back's, for each read (handback_of_held, and
  // acc_write_held at the top level)
  always_comb begin
    if (acc_wr_valid_i) begin
      assume (32'(acc_wr_i.slot) < NumSlots && held_q[wr_slot]);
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

endmodule
