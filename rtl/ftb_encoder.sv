`include "ftb_assert.svh"

module ftb_encoder
  import ftb_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  frame_cfg_t                 cfg_i,
    input  logic                       in_valid_i,
    output logic                       in_ready_o,
    input  sample_t                    in_i,
    input  logic       [NUM_SLOTS-1:0] slot_dead_i,
    output logic                       squash_valid_o,
    output tag_t                       squash_o,
    output logic                       feat_rd_en_o,
    output feat_addr_t                 feat_rd_addr_o,
    input  feat_data_t                 feat_rd_data_i,
    output logic                       out_valid_o,
    input  logic                       out_ready_i,
    output enc_out_t                   out_o,
    output logic                       perf_issue_o
);

  localparam int unsigned NumStages = 27;
  localparam int unsigned StRead = 9;
  localparam int unsigned BufDepth = NumStages + 4;
  localparam int unsigned CreditW = $clog2(BufDepth + 1);
  localparam int unsigned FeatW = NUM_FEATURES * FP16_W;

  // input handshake and dead-slot squash
  logic in_fire;
  logic issue;
  logic [CreditW-1:0] credit_q;
  logic out_fire;

  assign in_ready_o = 32'(credit_q) < BufDepth;
  assign in_fire = in_valid_i && in_ready_o;
  assign issue = in_fire && !slot_dead_i[in_i.slot];

  logic squash_valid_q;
  tag_t squash_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      squash_valid_q <= 1'b0;
    end else begin
      squash_valid_q <= in_fire && slot_dead_i[in_i.slot];
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_fire) begin
      squash_q <= '{slot: in_i.slot, idx: in_i.idx};
    end
  end

  assign squash_valid_o = squash_valid_q;
  assign squash_o = squash_q;

  // every live sample holds a buffer entry from issue to the output handshake
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else begin
      credit_q <= credit_q + CreditW'(issue) - CreditW'(out_fire);
    end
  end

  // stage valids and sample fields
  typedef struct packed {
    tag_t             tag;
    logic             head;
    logic [FIX_W-1:0] t;
    logic [FIX_W-1:0] delta;
  } side_t;

  logic  [NumStages:1] valid_q;
  side_t [NumStages:1] side_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[NumStages-1:1], issue};
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      side_q[1] <= '{
          tag: '{slot: in_i.slot, idx: in_i.idx},
          head: in_i.head,
          t: in_i.t,
          delta: in_i.delta
      };
    end
  end

  for (genvar stage = 2; stage <= NumStages; stage++) begin : g_side
    always_ff @(posedge clk_i) begin
      if (valid_q[stage-1]) begin
        side_q[stage] <= side_q[stage-1];
      end
    end
  end

  // level engines
  logic [NUM_FEATURES-1:0][FP16_W-1:0] feat;

  for (genvar level = 0; level < NUM_LEVELS; level++) begin : g_level
    ftb_level_engine u_engine (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .cfg_i        (cfg_i.level[level]),
        .hash_k_i     (cfg_i.hash_k),
        .stage_valid_i({valid_q, issue}),
        .pos_i        (in_i.pos),
        .rd_addr_o    (feat_rd_addr_o[level]),
        .rd_data_i    (feat_rd_data_i[level]),
        .feat_o       (feat[2*level+:2])
    );
  end

  assign feat_rd_en_o = valid_q[StRead];

  // the issue strobe leaves from a flop, a cycle late, to keep the dead-slot select off the port
  assign perf_issue_o = valid_q[1];

  // Output buffer. The features and the sample fields are held in two queues of BufDepth
  // entries that push and pop together, because one array of whole entries would pass the
  // size that synthesis builds from flops.
  logic buf_ready;
  logic [$clog2(BufDepth+1)-1:0] buf_count;
  logic [NUM_FEATURES-1:0][FP16_W-1:0] out_feat;
  logic side_buf_ready;
  logic side_buf_valid;
  logic [$clog2(BufDepth+1)-1:0] side_buf_count;
  side_t out_side;

  ftb_fifo #(
      .Width(FeatW),
      .Depth(BufDepth)
  ) u_feat_buf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (valid_q[NumStages]),
      .in_ready_o (buf_ready),
      .in_i       (feat),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_o      (out_feat),
      .count_o    (buf_count)
  );

  ftb_fifo #(
      .Width($bits(side_t)),
      .Depth(BufDepth)
  ) u_side_buf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (valid_q[NumStages]),
      .in_ready_o (side_buf_ready),
      .in_i       (side_q[NumStages]),
      .out_valid_o(side_buf_valid),
      .out_ready_i(out_ready_i),
      .out_o      (out_side),
      .count_o    (side_buf_count)
  );

  assign out_o = '{
          tag: out_side.tag,
          head: out_side.head,
          t: out_side.t,
          delta: out_side.delta,
          feat: out_feat
      };

  assign out_fire = out_valid_o && out_ready_i;

  // checks
  logic [CreditW-1:0] in_flight;

  always_comb begin
    in_flight = CreditW'(buf_count);
    for (int stage = 1; stage <= NumStages; stage++) begin
      in_flight += CreditW'(valid_q[stage]);
    end
  end

  `FTB_ASSERT_HS(in_hs, in_valid_i, in_ready_o, in_i)
  `FTB_ASSERT_HS(out_hs, out_valid_o, out_ready_i, out_o)
  `FTB_ASSERT(credit_bound, 32'(credit_q) <= BufDepth)
  `FTB_ASSERT(credit_matches, credit_q == in_flight)
  `FTB_ASSERT(buffer_never_full_on_push, valid_q[NumStages] |-> buf_ready)
  `FTB_ASSERT(
      buffers_in_step,
      {side_buf_ready, side_buf_valid, side_buf_count} == {buf_ready, out_valid_o, buf_count})
  `FTB_ASSERT(out_known, out_valid_o |-> !$isunknown(out_o))
  `FTB_ASSERT(squash_known, squash_valid_o |-> !$isunknown(squash_o))
  // the flag holds until the token is counted, because the segment cannot be accounted before
  `FTB_ASSERT(squash_still_dead, squash_valid_o |-> slot_dead_i[squash_o.slot])
  `FTB_ASSERT(in_known, in_valid_i |-> !$isunknown({in_i, slot_dead_i[in_i.slot]}))
  `FTB_ASSERT(read_addr_known, feat_rd_en_o |-> !$isunknown(feat_rd_addr_o))
  `FTB_ASSERT_KNOWN(ready_known, in_ready_o)
  `FTB_ASSERT_KNOWN(valid_known, {out_valid_o, squash_valid_o, feat_rd_en_o, perf_issue_o})
  `FTB_COVER(squash_seen, squash_valid_o)
  `FTB_COVER(credit_full, 32'(credit_q) == BufDepth)
  `FTB_COVER(out_stalled, out_valid_o && !out_ready_i)

endmodule
