`include "ftb_assert.svh"

module ftb_binner
  import ftb_pkg::*;
(
    input  logic    clk_i,
    input  logic    rst_ni,
    input  logic    in_valid_i,
    output logic    in_ready_o,
    input  sample_t in_i,
    output logic    out_valid_o,
    input  logic    out_ready_i,
    output sample_t out_o
);

  localparam int unsigned QueueDepth = 4;

  logic [$clog2(QueueDepth+1)-1:0] queue_count;

  // samples pass in arrival order
  ftb_fifo #(
      .Width($bits(sample_t)),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready_o),
      .in_i       (in_i),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_o      (out_o),
      .count_o    (queue_count)
  );

  `FTB_ASSERT_HS(in_stable, in_valid_i, in_ready_o, in_i)
  `FTB_ASSERT_HS(out_stable, out_valid_o, out_ready_i, out_o)
  `FTB_ASSERT_KNOWN(in_ready_known, in_ready_o)
  `FTB_ASSERT_KNOWN(out_valid_known, out_valid_o)
  `FTB_ASSERT(out_known, out_valid_o |-> !$isunknown(out_o))
  `FTB_COVER(queue_full, queue_count == 3'(QueueDepth))

endmodule
