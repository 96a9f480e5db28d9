`include "ftb_assert.svh"

module ftb_marcher_turn #(
    parameter  int unsigned NumWalkers = 2,
    parameter  bit          Hold       = 1'b0,
    localparam int unsigned WalkerW    = (NumWalkers > 1) ? $clog2(NumWalkers) : 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [NumWalkers-1:0] request_i,
    input  logic                  ready_i,
    input  logic                  take_i,
    output logic [   WalkerW-1:0] pick_o,
    output logic [NumWalkers-1:0] grant_o
);

  // first walker at or after the turn that asks
  function automatic logic [WalkerW-1:0] next_walker(logic [NumWalkers-1:0] request,
                                                     logic [WalkerW-1:0] turn);
    logic [WalkerW-1:0] pick;
    pick = turn;
    for (int offset = NumWalkers - 1; offset >= 0; offset--) begin
      logic [WalkerW:0] candidate;
      candidate = (WalkerW + 1)'(turn) + (WalkerW + 1)'(offset);
      if (candidate >= (WalkerW + 1)'(NumWalkers)) begin
        candidate -= (WalkerW + 1)'(NumWalkers);
      end
      if (request[candidate[WalkerW-1:0]]) begin
        pick = candidate[WalkerW-1:0];
      end
    end
    return pick;
  endfunction

  function automatic logic [WalkerW-1:0] after(logic [WalkerW-1:0] walker);
    return (32'(walker) == NumWalkers - 1) ? '0 : walker + 1'b1;
  endfunction

  if (NumWalkers < 2) begin : g_walker_check
    $fatal(1, "NumWalkers must be at least 2");
  end

  logic [WalkerW-1:0] turn_q;
  logic [WalkerW-1:0] pick;

  // a pick shown and not taken stays shown
  if (Hold) begin : g_hold
    logic               shown_q;
    logic [WalkerW-1:0] pick_q;

    always_comb begin
      if (shown_q) begin
        pick = pick_q;
      end else begin
        pick = next_walker(request_i, turn_q);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        shown_q <= 1'b0;
        pick_q  <= '0;
      end else begin
        shown_q <= (request_i != '0) && !ready_i;
        pick_q  <= pick;
      end
    end
  end else begin : g_no_hold
    assign pick = next_walker(request_i, turn_q);
  end

  always_comb begin
    grant_o = '0;
    grant_o[pick] = ready_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q <= '0;
    end else if (take_i) begin
      turn_q <= after(pick);
    end
  end

  assign pick_o = pick;

  `FTB_ASSERT(take_requested, take_i |-> request_i[pick])
  `FTB_ASSERT_KNOWN(pick_known, pick_o)

endmodule
