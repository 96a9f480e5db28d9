module ftb_formal_binner
  import ftb_pkg::*;
#(
    parameter int unsigned NumBins  = 4,
    parameter int unsigned BinDepth = 4,
    parameter int unsigned AgeLimit = 4
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  in_valid_i,
    input sample_t               in_i,
    input logic                  out_ready_i,
    input logic    [BRICK_W-1:0] watch_i
);

  localparam int unsigned AgeW = $clog2(AgeLimit + 2);

  logic    in_ready;
  logic    out_valid;
  sample_t out_sample;

  ftb_binner #(
      .NumBins (NumBins),
      .BinDepth(BinDepth),
      .AgeLimit(AgeLimit)
  ) u_binner (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .in_valid_i       (in_valid_i),
      .in_ready_o       (in_ready),
      .in_i             (in_i),
      .out_valid_o      (out_valid),
      .out_ready_i      (out_ready_i),
      .out_o            (out_sample),
      .idle_o           (),
      .perf_full_o      (),
      .perf_aged_o      (),
      .perf_aged_count_o()
  );

  `include "ftb_formal_reset.svh"

  // one brick, chosen freely at reset, stands for all of them
  logic [BRICK_W-1:0] watch_q;
  logic               watch_open;
  logic               watch_opening;
  logic [   AgeW-1:0] age_q;

  always_ff @(posedge clk_i) begin
    if (!started_q) begin
      watch_q <= watch_i;
    end
  end

  assign watch_open    = u_binner.brick_q[watch_q].open;
  assign watch_opening = u_binner.open_new && u_binner.in_brick == watch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else if (watch_opening) begin
      age_q <= AgeW'(1);
    end else if (watch_open && 32'(age_q) <= AgeLimit) begin
      age_q <= age_q + 1'b1;
    end else if (!watch_open) begin
      age_q <= '0;
    end
  end

  // every bin flushes within its age bound
  bin_age :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !watch_open || 32'(age_q) <= AgeLimit);

  reach_age_close :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      watch_open && 32'(age_q) == AgeLimit && u_binner.age_close);

endmodule
