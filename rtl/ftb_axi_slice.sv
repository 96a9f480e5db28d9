`include "ftb_assert.svh"

module ftb_axi_slice #(
    parameter int unsigned Width = 8
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  logic [Width-1:0] in_i,
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [Width-1:0] out_o
);

  logic push;
  logic pop;
  logic out_load;
  logic skid_load;
  logic out_valid_q;
  logic skid_valid_q;
  logic [Width-1:0] out_q;
  logic [Width-1:0] skid_q;

  // the output register takes the skid entry first, then the input
  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_q && out_ready_i;
  assign out_load = !out_valid_q || pop;
  assign skid_load = push && !out_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      if (out_load) begin
        out_valid_q  <= skid_valid_q || push;
        skid_valid_q <= 1'b0;
      end else if (push) begin
        skid_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load) begin
      out_q <= skid_valid_q ? skid_q : in_i;
    end
    if (skid_load) begin
      skid_q <= in_i;
    end
  end

  assign in_ready_o  = !skid_valid_q;
  assign out_valid_o = out_valid_q;
  assign out_o       = out_q;

  `FTB_ASSERT(skid_behind_out, skid_valid_q |-> out_valid_q)
  `FTB_ASSERT_HS(out_stable, out_valid_o, out_ready_i, out_o)
  `FTB_ASSERT_KNOWN(out_valid_known, out_valid_o)

endmodule
