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

  logic      pick_valid_q;
  pick_t     pick_q;
  logic      pick_ready;
  logic      rb_rd_valid;
  tag_t      rb_rd_tag;
  rb_entry_t rb_rd_entry;
  logic      acc_wr_valid;
  acc_wr_t   acc_wr;
  logic      handback_valid;
  handback_t handback;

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
      .acc_rd_valid_o   (),
      .acc_rd_slot_o    (),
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

  // each slot's entries are read in increasing index from the pick
  read_of_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !rb_rd_valid || (32'(rb_rd_tag.slot) < NumSlots && held_q[SlotW'(rb_rd_tag.slot)]));
  read_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !rb_rd_valid || 32'(rb_rd_tag.idx) == 32'(read_next_q[SlotW'(rb_rd_tag.slot)]));

  reach_full_segment :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      handback_valid && 32'(handback.composited) == SegMax);
  reach_terminate :
  cover property (@(posedge clk_i) disable iff (!rst_ni) handback_valid && handback.terminate);
  reach_resume :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      handback_valid && handback_start == 1 && handback.composited == 1);

endmodule
