module ftb_rst_sync #(
    parameter int unsigned Stages = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic [Stages-1:0] sync_q;

  // asserted at once, released after the synchronizer stages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[Stages-2:0], 1'b1};
    end
  end

  assign rst_no = sync_q[Stages-1];

  // checks: the output is low on every edge that sees rst_ni low, having dropped with it, and on
  // the Stages edges after, and it is high once rst_ni has been high for Stages + 1 edges
  `include "ftb_assert.svh"
  `FTB_ASSERT_NORST(low_in_release, !rst_ni |-> !rst_no [* Stages + 1])
  `FTB_ASSERT_NORST(high_after_release, rst_ni [* Stages + 1] |-> rst_no)

endmodule
