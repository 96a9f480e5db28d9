`include "ftb_assert.svh"

module ftb_marcher
  import ftb_pkg::*;
#(
    parameter int unsigned NumWalkers = 2,
    parameter int unsigned NumThreads = 16,
    parameter int unsigned QueueDepth = 16
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_cfg_t                 cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [NUM_SLOTS-1:0] slot_dead_i,
    input  logic                       occ_wr_valid_i,
    input  occ_wr_t                    occ_wr_i,
    input  logic       [NUM_LANES-1:0] march_req_valid_i,
    output logic       [NUM_LANES-1:0] march_req_ready_o,
    input  march_req_t [NUM_LANES-1:0] march_req_i,
    output logic       [NUM_LANES-1:0] seg_end_valid_o,
    input  logic       [NUM_LANES-1:0] seg_end_ready_i,
    output seg_end_t   [NUM_LANES-1:0] seg_end_o,
    output logic                       sample_valid_o,
    input  logic                       sample_ready_i,
    output sample_t                    sample_o,
    output logic                       idle_o,
    output logic                       perf_emitted_o,
    output lane_perf_t [NUM_LANES-1:0] perf_lane_o
);

  localparam int unsigned RecipExp = 26;
  localparam int unsigned RecipW = RecipExp + 1;
  localparam int unsigned RecipCountW = $clog2(RecipW + 1);

  // sample spacing, a zero DT marches at 1, and the proposal pass
  logic [FIX_W-1:0] dt_q;
  logic proposal_q;
  logic [PROP_P_W-1:0] prop_p_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dt_q       <= FIX_W'(1);
      proposal_q <= 1'b0;
      prop_p_q   <= '0;
    end else begin
      dt_q       <= (cfg_i.dt == '0) ? FIX_W'(1) : cfg_i.dt;
      proposal_q <= cfg_i.proposal;
      prop_p_q   <= cfg_i.prop_p;
    end
  end

  // frame reciprocal of dt, floor(2^26 / dt), found one bit a cycle whenever dt changes;
  // it reads as zero until it is done, which only shortens the skips
  logic [FIX_W-1:0] recip_dt_q;
  logic [RecipCountW-1:0] recip_left_q;
  logic [FIX_W-1:0] recip_rem_q;
  logic [RecipW-1:0] recip_quot_q;
  logic recip_done_q;
  logic [RecipW-1:0] recip;
  logic [FIX_W:0] recip_trial;

  assign recip_trial = {recip_rem_q[FIX_W-1:0], (recip_left_q == RecipCountW'(RecipW))};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recip_dt_q   <= '0;
      recip_left_q <= '0;
      recip_rem_q  <= '0;
      recip_quot_q <= '0;
      recip_done_q <= 1'b0;
    end else if (recip_dt_q != dt_q) begin
      recip_dt_q   <= dt_q;
      recip_left_q <= RecipCountW'(RecipW);
      recip_rem_q  <= '0;
      recip_quot_q <= '0;
      recip_done_q <= 1'b0;
    end else if (recip_left_q != '0) begin
      recip_left_q <= recip_left_q - 1'b1;
      if (recip_trial >= {1'b0, recip_dt_q}) begin
        recip_rem_q  <= FIX_W'(recip_trial - {1'b0, recip_dt_q});
        recip_quot_q <= {recip_quot_q[RecipW-2:0], 1'b1};
      end else begin
        recip_rem_q  <= FIX_W'(recip_trial);
        recip_quot_q <= {recip_quot_q[RecipW-2:0], 1'b0};
      end
      recip_done_q <= recip_left_q == RecipCountW'(1);
    end
  end

  assign recip = recip_done_q ? recip_quot_q : '0;

  // lanes
  logic [NUM_LANES-1:0] lane_busy;
  logic [NUM_LANES-1:0] lane_valid;
  logic [NUM_LANES-1:0] lane_pop;
  sample_t [NUM_LANES-1:0] lane_sample;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    ftb_marcher_lane #(
        .Lane      (lane),
        .NumWalkers(NumWalkers),
        .NumThreads(NumThreads),
        .QueueDepth(QueueDepth),
        .RecipW    (RecipW),
        .RecipExp  (RecipExp)
    ) u_lane (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .dt_i           (dt_q),
        .recip_i        (recip),
        .contact_i      (cfg_i.contact),
        .proposal_i     (proposal_q),
        .prop_p_i       (prop_p_q),
        .slot_dead_i    (slot_dead_i),
        .occ_wr_valid_i (occ_wr_valid_i),
        .occ_wr_i       (occ_wr_i),
        .req_valid_i    (march_req_valid_i[lane]),
        .req_ready_o    (march_req_ready_o[lane]),
        .req_i          (march_req_i[lane]),
        .seg_end_valid_o(seg_end_valid_o[lane]),
        .seg_end_ready_i(seg_end_ready_i[lane]),
        .seg_end_o      (seg_end_o[lane]),
        .sample_valid_o (lane_valid[lane]),
        .sample_ready_i (lane_pop[lane]),
        .sample_o       (lane_sample[lane]),
        .busy_o         (lane_busy[lane]),
        .perf_o         (perf_lane_o[lane])
    );
  end

  // round robin onto the binner port
  logic out_valid_q;
  sample_t out_q;
  logic out_load;
  logic [LANE_W-1:0] rr_q;
  logic [LANE_W-1:0] grant;

  always_comb begin
    logic [LANE_W-1:0] candidate;
    grant = '0;
    for (int offset = NUM_LANES - 1; offset >= 0; offset--) begin
      candidate = rr_q + LANE_W'(offset);
      if (lane_valid[candidate]) begin
        grant = candidate;
      end
    end
  end

  assign out_load = (|lane_valid) && (!out_valid_q || sample_ready_i);

  always_comb begin
    lane_pop = '0;
    lane_pop[grant] = out_load;
  end

  // the emitted strobe leaves from a flop, a cycle late, to keep the binner's ready off the port
  logic perf_emitted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      rr_q <= '0;
      perf_emitted_q <= 1'b0;
    end else begin
      perf_emitted_q <= out_valid_q && sample_ready_i;
      if (out_load) begin
        out_valid_q <= 1'b1;
        rr_q <= grant + 1'b1;
      end else if (sample_ready_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load) begin
      out_q <= lane_sample[grant];
    end
  end

  assign sample_valid_o = out_valid_q;
  assign sample_o = out_q;
  assign perf_emitted_o = perf_emitted_q;
  assign idle_o = !(|lane_busy) && !out_valid_q;

  `FTB_ASSERT(occ_write_idle, occ_wr_valid_i |-> idle_o && (march_req_valid_i == '0))
  `FTB_ASSERT(occ_coarse_range,
              occ_wr_valid_i && !occ_wr_i.fine |-> (32'(occ_wr_i.addr) < SCENE_COARSE_BEATS))
  `FTB_ASSERT(recip_low,
              recip_done_q |-> (64'(recip_quot_q) * 64'(recip_dt_q)) <= (64'(1) << RecipExp))
  `FTB_ASSERT(recip_close,
              recip_done_q |-> (64'(recip_quot_q) + 1) * 64'(recip_dt_q) > (64'(1) << RecipExp))
  `FTB_ASSERT(out_from_lane, out_load |-> lane_valid[grant])
  `FTB_ASSERT(out_one_pop, $countones(lane_pop) <= 1)
  `FTB_ASSERT_HS(sample_stable, sample_valid_o, sample_ready_i, sample_o)
  `FTB_ASSERT_KNOWN(sample_valid_known, sample_valid_o)
  `FTB_ASSERT_KNOWN(idle_known, idle_o)
  `FTB_ASSERT(sample_known, sample_valid_o |-> !$isunknown(sample_o))
  `FTB_COVER(all_lanes_valid, &lane_valid)
  `FTB_COVER(out_stalled, sample_valid_o && !sample_ready_i)

endmodule
