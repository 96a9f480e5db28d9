module ftb_raygen_delay #(
    parameter int unsigned Width = 1,
    parameter int unsigned Depth = 1
) (
    input  logic             clk_i,
    input  logic [Width-1:0] in_i,
    output logic [Width-1:0] out_o
);

  if (Depth == 0) begin : g_wire
    assign out_o = in_i;
  end else begin : g_chain
    logic [Width-1:0] stage_q[Depth];

    always_ff @(posedge clk_i) begin
      stage_q[0] <= in_i;
      for (int s = 1; s < Depth; s++) begin
        stage_q[s] <= stage_q[s-1];
      end
    end

    assign out_o = stage_q[Depth-1];
  end

  // checks: the output is the input of Depth edges before, once the chain has filled
  `include "ftb_assert.svh"
  if (Depth > 0) begin : g_check
`ifndef FTB_NO_ASSERT
    logic in_known;

    assign in_known = !$isunknown(in_i);
`endif
    `FTB_ASSERT_NORST(out_of_in, ##Depth $past(in_known, Depth) |-> out_o == $past(in_i, Depth))
  end

endmodule
