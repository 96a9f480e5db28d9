`include "ftb_assert.svh"

module ftb_axi_rbuf
  import ftb_pkg::*;
#(
    parameter  int unsigned Depth  = 256,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic       [AXI_LEN_W-1:0] fit_len_i,
    output logic                       fit_o,
    input  logic                       reserve_i,
    input  logic                       push_i,
    input  axi_rdata_t                 push_data_i,
    output logic                       out_valid_o,
    input  logic                       out_ready_i,
    output axi_rdata_t                 out_o
);

  localparam int unsigned SumW = CountW + 1;

  logic [CountW-1:0] reserved_q;
  logic [CountW-1:0] expected_q;
  logic [SumW-1:0] burst_beats;
  logic [SumW-1:0] fit_sum;
  logic [SumW-1:0] reserve_beats;
  logic pop;
  logic fifo_in_ready;
  logic [$clog2(Depth+1)-1:0] fifo_count;

  // space check for the candidate burst
  assign burst_beats = SumW'(fit_len_i) + SumW'(1);
  assign fit_sum = SumW'(reserved_q) + burst_beats;
  assign fit_o = fit_sum <= SumW'(Depth);

  assign reserve_beats = reserve_i ? burst_beats : '0;
  assign pop = out_valid_o && out_ready_i;

  // reserved counts beats of issued bursts until the client takes them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
      expected_q <= '0;
    end else begin
      reserved_q <= CountW'(SumW'(reserved_q) + reserve_beats - SumW'(pop));
      expected_q <= CountW'(SumW'(expected_q) + reserve_beats - SumW'(push_i));
    end
  end

  ftb_fifo #(
      .Width($bits(axi_rdata_t)),
      .Depth(Depth)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (push_i),
      .in_ready_o (fifo_in_ready),
      .in_i       (push_data_i),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_o      (out_o),
      .count_o    (fifo_count)
  );

  `FTB_ASSERT(reserved_bound, 32'(reserved_q) <= Depth)
  `FTB_ASSERT(beat_has_space, push_i |-> (expected_q != '0))
  `FTB_ASSERT(push_accepted, push_i |-> fifo_in_ready)
  `FTB_ASSERT(reserved_matches, 32'(fifo_count) + 32'(expected_q) == 32'(reserved_q))
  `FTB_ASSERT_HS(out_stable, out_valid_o, out_ready_i, out_o)
  `FTB_ASSERT_KNOWN(out_valid_known, out_valid_o)

endmodule
