`include "ftb_assert.svh"

module ftb_tagmgr_drain #(
    parameter  int unsigned NumSlots  = ftb_pkg::NUM_SLOTS,
    parameter  int unsigned GroupSize = 32,
    localparam int unsigned SlotW     = (NumSlots > 1) ? $clog2(NumSlots) : 1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [NumSlots-1:0] pending_i,
    output logic [NumSlots-1:0] take_o,
    output logic                out_valid_o,
    output logic [   SlotW-1:0] out_slot_o,
    output logic                busy_o
);

  localparam int unsigned Width = (GroupSize < NumSlots) ? GroupSize : NumSlots;
  localparam int unsigned Groups = NumSlots / Width;
  localparam int unsigned IndexW = (Width > 1) ? $clog2(Width) : 1;
  localparam int unsigned GroupW = (Groups > 1) ? $clog2(Groups) : 1;

  localparam int unsigned PickW = (Width > Groups) ? Width : Groups;
  localparam int unsigned PickIndexW = (PickW > 1) ? $clog2(PickW) : 1;

  typedef struct packed {
    logic                  found;
    logic [PickIndexW-1:0] index;
    logic [PickW-1:0]      one_hot;
  } pick_t;

  // first set bit at or after the pointer, wrapping, for the slots and for the groups. The
  // index and the one-hot form are built side by side, so neither waits on the other.
  function automatic pick_t first_set(logic [PickW-1:0] vector, logic [PickIndexW-1:0] from);
    pick_t             upper;
    pick_t             any;
    logic  [PickW-1:0] upper_flags;
    upper       = '0;
    any         = '0;
    upper_flags = vector & ({PickW{1'b1}} << from);
    for (int i = PickW - 1; i >= 0; i--) begin
      if (vector[i]) begin
        any.found = 1'b1;
        any.index = PickIndexW'(i);
      end
      if (upper_flags[i]) begin
        upper.found = 1'b1;
        upper.index = PickIndexW'(i);
      end
    end
    for (int i = 0; i < PickW; i++) begin
      upper.one_hot[i] = upper_flags[i] && (upper_flags & ((PickW'(1) << i) - 1'b1)) == '0;
      any.one_hot[i]   = vector[i] && (vector & ((PickW'(1) << i) - 1'b1)) == '0;
    end
    return upper.found ? upper : any;
  endfunction

  function automatic logic [IndexW-1:0] index_after(logic [IndexW-1:0] index);
    return (32'(index) == Width - 1) ? '0 : IndexW'(32'(index) + 1);
  endfunction

  function automatic logic [GroupW-1:0] group_after(logic [GroupW-1:0] index);
    return (32'(index) == Groups - 1) ? '0 : GroupW'(32'(index) + 1);
  endfunction

  // two slots held per group, taken from the group's pending flags round robin; a
  // group refills only while it holds fewer than two, so the take does not wait for
  // the choice among the groups
  logic  [Groups-1:0][       1:0]             hold_count_q;
  logic  [Groups-1:0]                         hold_head_q;
  logic  [Groups-1:0][       1:0][IndexW-1:0] hold_index_q;
  logic  [Groups-1:0][IndexW-1:0]             pointer_q;
  logic  [Groups-1:0]                         hold_valid;
  pick_t [Groups-1:0]                         candidate;
  logic  [Groups-1:0]                         load;
  logic  [Groups-1:0]                         pop;

  // one held slot a cycle to the output, round robin over the groups
  pick_t                                      grant;
  logic  [GroupW-1:0]                         grant_group;
  logic  [ SlotW-1:0]                         grant_slot;
  logic  [GroupW-1:0]                         group_pointer_q;
  logic                                       out_valid_q;
  logic  [ SlotW-1:0]                         out_slot_q;

  for (genvar g = 0; g < Groups; g++) begin : g_valid
    assign hold_valid[g] = hold_count_q[g] != '0;
  end

  assign grant       = first_set(PickW'(hold_valid), PickIndexW'(group_pointer_q));
  assign grant_group = GroupW'(grant.index);

  // the held slot is selected by the one-hot grant, so no index is decoded again
  always_comb begin
    grant_slot = '0;
    for (int g = 0; g < Groups; g++) begin
      if (grant.one_hot[g]) begin
        grant_slot = grant_slot | SlotW'(g * Width + 32'(hold_index_q[g][hold_head_q[g]]));
      end
    end
  end

  always_comb begin
    for (int g = 0; g < Groups; g++) begin
      candidate[g] = first_set(PickW'(pending_i[g*Width+:Width]), PickIndexW'(pointer_q[g]));
      pop[g]       = grant.one_hot[g];
      load[g]      = candidate[g].found && hold_count_q[g] != 2'd2;
      for (int i = 0; i < Width; i++) begin
        take_o[g*Width+i] = load[g] && candidate[g].one_hot[i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_count_q    <= '0;
      hold_head_q     <= '0;
      hold_index_q    <= '0;
      pointer_q       <= '0;
      group_pointer_q <= '0;
      out_valid_q     <= 1'b0;
      out_slot_q      <= '0;
    end else begin
      for (int g = 0; g < Groups; g++) begin
        hold_count_q[g] <= hold_count_q[g] + 2'(load[g]) - 2'(pop[g]);
        if (pop[g]) begin
          hold_head_q[g] <= !hold_head_q[g];
        end
        if (load[g]) begin
          hold_index_q[g][hold_head_q[g]^(hold_count_q[g]!=2'd0)] <= IndexW'(candidate[g].index);
          pointer_q[g] <= index_after(IndexW'(candidate[g].index));
        end
      end
      out_valid_q <= grant.found;
      if (grant.found) begin
        out_slot_q      <= grant_slot;
        group_pointer_q <= group_after(grant_group);
      end
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_slot_o  = out_slot_q;
  assign busy_o      = out_valid_q || (|hold_valid);

  // a slot is pending or held, never both
  for (genvar g = 0; g < Groups; g++) begin : g_check
    `FTB_ASSERT(held_not_pending,
                hold_count_q[g] != '0 |-> !pending_i[g*Width+32'(hold_index_q[g][hold_head_q[g]])])
    `FTB_ASSERT(
        second_not_pending,
        hold_count_q[g] == 2'd2 |-> !pending_i[g*Width+32'(hold_index_q[g][!hold_head_q[g]])])
    `FTB_ASSERT(hold_bound, hold_count_q[g] <= 2'd2)
  end
  `FTB_ASSERT(groups_divide, Groups * Width == NumSlots)
  `FTB_ASSERT_KNOWN(out_valid_known, out_valid_o)

endmodule
