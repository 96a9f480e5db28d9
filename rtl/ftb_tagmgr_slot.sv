`include "ftb_assert.svh"

module ftb_tagmgr_slot #(
    parameter  int unsigned SegMax = ftb_pkg::SEG_MAX,
    localparam int unsigned IdxW   = (SegMax > 1) ? $clog2(SegMax) : 1,
    localparam int unsigned CntW   = $clog2(SegMax + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              issue_i,
    input  logic [  IdxW-1:0] issue_idx_i,
    input  logic              rsp_i,
    input  logic [  IdxW-1:0] rsp_idx_i,
    input  logic              squash_i,
    input  logic              count_i,
    input  logic [  CntW-1:0] count_n_i,
    input  logic              handback_i,
    input  logic [  CntW-1:0] handback_next_i,
    input  logic [  CntW-1:0] handback_composited_i,
    input  logic              handback_terminate_i,
    input  logic              pick_i,
    input  logic              push_i,
    input  logic              done_ack_i,
    output logic [SegMax-1:0] valid_o,
    output logic [  CntW-1:0] next_o,
    output logic              dead_o,
    output logic              wake_o,
    output logic              done_o,
    output logic              open_o,
    output logic [SegMax-1:0] reserved_o,
    output logic [  CntW-1:0] dropped_o,
    output logic              term_last_o
);

  localparam int unsigned SumW = CntW + 1;

  logic [SegMax-1:0] reserved_q;
  logic [SegMax-1:0] valid_q;
  logic [  CntW-1:0] count_q;
  logic              known_q;
  logic [  CntW-1:0] next_q;
  logic [  CntW-1:0] squashed_q;
  logic              held_q;
  logic              queued_q;
  logic              dead_q;
  logic              wake_q;
  logic              done_q;

  logic              rsp_ok;
  logic [SegMax-1:0] reserved_d;
  logic              held_mid;
  logic              queued_mid;
  logic              dead_mid;
  logic              known_mid;
  logic [  CntW-1:0] count_mid;
  logic [  CntW-1:0] next_mid;
  logic [SegMax-1:0] valid_mid;
  logic [SegMax-1:0] upper;
  logic [SegMax-1:0] drop;
  logic [SegMax-1:0] valid_kept;
  logic [  CntW-1:0] drop_count;
  logic [  CntW-1:0] held_drop;
  logic              rsp_new;
  logic              rsp_dropped;
  logic [  CntW-1:0] squashed_base;
  logic [       1:0] late_count;
  logic [  CntW-1:0] squashed_late [3];
  logic [  SumW-1:0] settled_late  [3];
  logic [  CntW-1:0] squashed_mid;
  logic              accounted;
  logic              wake;

  // every event of the cycle in one update
  assign rsp_ok     = rsp_i && reserved_q[rsp_idx_i];
  assign reserved_o = reserved_q;

  always_comb begin
    reserved_d = reserved_q;
    if (rsp_ok) begin
      reserved_d[rsp_idx_i] = 1'b0;
    end
    if (issue_i) begin
      reserved_d[issue_idx_i] = 1'b1;
    end

    held_mid   = (held_q && !handback_i) || pick_i;
    queued_mid = queued_q && !pick_i;
    next_mid   = handback_i ? handback_next_i : next_q;
    dead_mid   = dead_q || (handback_i && handback_terminate_i);
    known_mid  = known_q || count_i;
    count_mid  = count_i ? count_n_i : count_q;

    valid_mid  = valid_q;
    if (rsp_ok) begin
      valid_mid[rsp_idx_i] = 1'b1;
    end

    // a dead slot drops every entry from its next index on
    for (int i = 0; i < SegMax; i++) begin
      upper[i] = 32'(i) >= 32'(next_mid);
    end
    drop        = dead_mid ? (valid_mid & upper) : '0;
    valid_kept  = valid_mid & ~drop;

    // the response and the squash token are counted apart from the entries already
    // held, so that they only select among three sums that do not depend on them
    rsp_new     = rsp_ok && !valid_q[rsp_idx_i];
    rsp_dropped = dead_mid && rsp_new && upper[rsp_idx_i];
    held_drop   = '0;
    for (int i = 0; i < SegMax; i++) begin
      held_drop = held_drop + CntW'(dead_mid && valid_q[i] && upper[i]);
    end
    drop_count = held_drop + CntW'(rsp_dropped);
    squashed_base = squashed_q + held_drop;
    for (int k = 0; k < 3; k++) begin
      squashed_late[k] = squashed_base + CntW'(k);
      settled_late[k]  = SumW'(next_mid) + SumW'(squashed_late[k]);
    end
    late_count = 2'(rsp_dropped) + 2'(squash_i);
    squashed_mid = squashed_late[late_count];
    accounted = known_mid && !held_mid && (settled_late[late_count] == SumW'(count_mid));

    wake = !accounted && !held_mid && !queued_mid && !dead_mid
        && (32'(next_mid) < SegMax) && valid_kept[IdxW'(next_mid)];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
      valid_q    <= '0;
      count_q    <= '0;
      known_q    <= 1'b0;
      next_q     <= '0;
      squashed_q <= '0;
      held_q     <= 1'b0;
      queued_q   <= 1'b0;
      dead_q     <= 1'b0;
      wake_q     <= 1'b0;
      done_q     <= 1'b0;
    end else begin
      reserved_q <= reserved_d;
      wake_q     <= (wake_q && !push_i) || wake;
      done_q     <= (done_q && !done_ack_i) || accounted;
      queued_q   <= queued_mid || wake;
      held_q     <= held_mid;
      if (accounted) begin
        valid_q    <= '0;
        count_q    <= '0;
        known_q    <= 1'b0;
        next_q     <= '0;
        squashed_q <= '0;
        dead_q     <= 1'b0;
      end else begin
        valid_q    <= valid_kept;
        count_q    <= count_mid;
        known_q    <= known_mid;
        next_q     <= next_mid;
        squashed_q <= squashed_mid;
        dead_q     <= dead_mid;
      end
    end
  end

  assign valid_o = valid_q;
  assign next_o = next_q;
  assign dead_o = dead_q;
  assign wake_o = wake_q;
  assign done_o = done_q;
  assign dropped_o = drop_count;

  // the terminating sample was the last one of a segment whose n was known
  assign term_last_o = handback_i && handback_terminate_i && known_mid && (next_mid == count_mid);
  assign open_o    = known_q || held_q || queued_q || dead_q || wake_q || done_q
      || next_q != '0 || squashed_q != '0 || reserved_q != '0 || valid_q != '0;

  // event contracts
  `FTB_ASSERT(issue_unique, issue_i |-> !reserved_q[issue_idx_i])
  `FTB_ASSERT(pick_when_queued, pick_i |-> queued_q && !wake_q && !held_q)
  `FTB_ASSERT(handback_when_held, handback_i |-> held_q)
  `FTB_ASSERT(handback_next,
              handback_i |-> SumW'(handback_next_i) == SumW'(next_q) + SumW'(handback_composited_i))
  `FTB_ASSERT(handback_of_valid,
              handback_i && handback_composited_i != '0 |-> valid_q[IdxW'(next_q)])
  `FTB_ASSERT(push_when_waking, push_i |-> wake_q)
  `FTB_ASSERT(done_ack_when_done, done_ack_i |-> done_q)
  `FTB_ASSERT(count_once, count_i |-> !known_q)
  `FTB_ASSERT(squash_when_dead, squash_i |-> dead_q)
  `FTB_ASSERT(no_reserve_at_account, accounted |-> reserved_d == '0 && !queued_mid)
  `FTB_ASSERT(one_done_pending, accounted |-> !done_q)
  `FTB_ASSERT(settled_bound, known_q |-> SumW'(next_q) + SumW'(squashed_q) <= SumW'(count_q))
  `FTB_ASSERT(held_or_queued, !(held_q && queued_q))
  `FTB_ASSERT(dead_not_queued, dead_q |-> !queued_q && !held_q)
  `FTB_ASSERT(terminate_once, handback_i && handback_terminate_i |-> !dead_q)
  `FTB_ASSERT(dead_drops_all, dead_q |-> (valid_q & upper) == '0)
  `FTB_ASSERT(dead_until_accounted, dead_q && !accounted |=> dead_q)

endmodule
