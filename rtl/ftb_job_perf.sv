`include "ftb_assert.svh"

module ftb_job_perf
  import ftb_pkg::*;
#(
    localparam int unsigned NumCounters = NUM_PERF,
    localparam int unsigned NumLaneCounters = 6
) (
    input  logic                                                               clk_i,
    input  logic                                                               rst_ni,
    input  logic                                                               clear_i,
    input  logic                                                               busy_i,
    input  perf_event_t                                                        event_i,
    output logic        [NumCounters-1:0][     APB_DATA_W-1:0]                 count_o,
    output logic        [  NUM_LANES-1:0][NumLaneCounters-1:0][APB_DATA_W-1:0] lane_count_o
);

  typedef enum int unsigned {
    PerfCycles      = 0,
    PerfRays        = 1,
    PerfEmitted     = 2,
    PerfIssued      = 3,
    PerfComposited  = 4,
    PerfSquashed    = 5,
    PerfEncIssue    = 6,
    PerfEncWindow   = 7,
    PerfMlpStall    = 8,
    PerfSegments    = 9,
    PerfSlotCycles  = 10,
    PerfSlotsPeak   = 11,
    PerfBinsFull    = 12,
    PerfBinsAged    = 13,
    PerfBinPeak     = 14,
    PerfTerminated  = 15,
    PerfTermLast    = 16,
    PerfEncKill     = 17,
    PerfEncHeld     = 18,
    PerfEncGap      = 19,
    PerfEncOpen     = 20,
    PerfEncEmpty    = 21,
    PerfTiles       = 22,
    PerfBinsEarly   = 23,
    PerfHinted      = 24,
    PerfHintSkipped = 25,
    PerfProposal    = 26,
    PerfMain        = 27
  } perf_index_e;

  typedef enum int unsigned {
    LaneIssue      = 0,
    LaneCredit     = 1,
    LaneNoEligible = 2,
    LaneNoThread   = 3,
    LanePoints     = 4,
    LaneSkips      = 5
  } lane_index_e;

  localparam int unsigned NumCauses = 5;
  localparam int unsigned FirstCause = PerfEncKill;

  // events and busy are registered together to keep them aligned
  perf_event_t event_q;
  logic busy_q;
  logic enc_seen_q;
  logic [APB_DATA_W-1:0] enc_elapsed_q;
  logic [APB_DATA_W-1:0] enc_elapsed_d;
  logic [NumCounters-1:0][APB_DATA_W-1:0] count_q;
  logic [NumCounters-1:0][APB_DATA_W-1:0] increment;
  logic [NumCounters-1:0] accumulate;
  logic slots_higher;
  logic bin_closed;
  logic bin_higher;
  logic [NumCauses-1:0][APB_DATA_W-1:0] cause_run_q;
  logic [NumCauses-1:0] cause_hit;
  logic [NUM_LANES-1:0][NumLaneCounters-1:0][APB_DATA_W-1:0] lane_count_q;
  logic [NUM_LANES-1:0][NumLaneCounters-1:0][APB_DATA_W-1:0] lane_increment;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
      busy_q  <= 1'b0;
    end else begin
      event_q <= event_i;
      busy_q  <= busy_i;
    end
  end

  always_comb begin
    increment                  = '0;
    increment[PerfCycles]      = APB_DATA_W'(busy_q);
    increment[PerfRays]        = APB_DATA_W'(event_q.rays);
    increment[PerfEmitted]     = APB_DATA_W'(event_q.emitted);
    increment[PerfIssued]      = APB_DATA_W'(event_q.mlp_issue);
    increment[PerfComposited]  = APB_DATA_W'(event_q.composited);
    increment[PerfSquashed]    = APB_DATA_W'(event_q.squashed);
    increment[PerfEncIssue]    = APB_DATA_W'(event_q.enc_issue);
    increment[PerfMlpStall]    = APB_DATA_W'(event_q.mlp_stall);
    increment[PerfSegments]    = APB_DATA_W'(event_q.segment);
    increment[PerfSlotCycles]  = APB_DATA_W'(event_q.slots_in_use);
    increment[PerfBinsFull]    = APB_DATA_W'(event_q.bin_full);
    increment[PerfBinsAged]    = APB_DATA_W'(event_q.bin_aged);
    increment[PerfBinsEarly]   = APB_DATA_W'(event_q.bin_early);
    increment[PerfTerminated]  = APB_DATA_W'(event_q.terminated);
    increment[PerfTermLast]    = APB_DATA_W'(event_q.term_last);
    increment[PerfTiles]       = APB_DATA_W'(event_q.tile_written);
    increment[PerfHinted]      = APB_DATA_W'(event_q.hinted);
    increment[PerfHintSkipped] = APB_DATA_W'(event_q.hint_skipped);
    increment[PerfProposal]    = APB_DATA_W'(event_q.mlp_issue_proposal);
    increment[PerfMain]        = APB_DATA_W'(event_q.mlp_issue && !event_q.mlp_issue_proposal);
  end

  always_comb begin
    accumulate                = '1;
    accumulate[PerfEncWindow] = 1'b0;
    accumulate[PerfSlotsPeak] = 1'b0;
    accumulate[PerfBinPeak]   = 1'b0;
    for (int c = 0; c < NumCauses; c++) begin
      accumulate[FirstCause+c] = 1'b0;
    end
  end

  // peaks compare only the low bits, the upper ones of a peak never get set
  assign slots_higher = event_q.slots_in_use > count_q[PerfSlotsPeak][$bits(
      event_q.slots_in_use
  )-1:0];
  assign bin_closed = event_q.bin_aged || event_q.bin_early;
  assign bin_higher = bin_closed && (event_q.bin_aged_count > count_q[PerfBinPeak][$bits(
      event_q.bin_aged_count
  )-1:0]);

  // cycles since the first encoder issue, both ends included
  always_comb begin
    enc_elapsed_d = enc_elapsed_q;
    if (enc_seen_q) begin
      enc_elapsed_d = enc_elapsed_q + 1'b1;
    end else if (event_q.enc_issue) begin
      enc_elapsed_d = APB_DATA_W'(1);
    end
  end

  // encoder causes run on from the first issue and are copied out at each issue, so that the
  // cycles after the last issue of a frame are never counted
  always_comb begin
    for (int c = 0; c < NumCauses; c++) begin
      cause_hit[c] = enc_seen_q && (event_q.enc_cycle == enc_cycle_e'(c + 1));
    end
  end

  // cycles count while busy, events from one start to the next
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q       <= '0;
      enc_seen_q    <= 1'b0;
      enc_elapsed_q <= '0;
      cause_run_q   <= '0;
    end else if (clear_i) begin
      count_q       <= '0;
      enc_seen_q    <= 1'b0;
      enc_elapsed_q <= '0;
      cause_run_q   <= '0;
    end else begin
      for (int i = 0; i < NumCounters; i++) begin
        if (accumulate[i]) begin
          count_q[i] <= count_q[i] + increment[i];
        end
      end
      if (slots_higher) begin
        count_q[PerfSlotsPeak] <= APB_DATA_W'(event_q.slots_in_use);
      end
      if (bin_higher) begin
        count_q[PerfBinPeak] <= APB_DATA_W'(event_q.bin_aged_count);
      end
      for (int c = 0; c < NumCauses; c++) begin
        if (cause_hit[c]) begin
          cause_run_q[c] <= cause_run_q[c] + 1'b1;
        end
      end
      enc_elapsed_q <= enc_elapsed_d;
      if (event_q.enc_issue) begin
        enc_seen_q             <= 1'b1;
        count_q[PerfEncWindow] <= enc_elapsed_d;
        for (int c = 0; c < NumCauses; c++) begin
          count_q[FirstCause+c] <= cause_run_q[c];
        end
      end
    end
  end

  // marcher lanes, counted while busy
  always_comb begin
    lane_increment = '0;
    for (int k = 0; k < NUM_LANES; k++) begin
      if (busy_q) begin
        lane_increment[k][event_q.lane[k].cycle] = APB_DATA_W'(1);
        lane_increment[k][LanePoints]            = APB_DATA_W'(event_q.lane[k].points);
        lane_increment[k][LaneSkips]             = APB_DATA_W'(event_q.lane[k].skips);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_count_q <= '0;
    end else if (clear_i) begin
      lane_count_q <= '0;
    end else begin
      for (int k = 0; k < NUM_LANES; k++) begin
        for (int i = 0; i < NumLaneCounters; i++) begin
          lane_count_q[k][i] <= lane_count_q[k][i] + lane_increment[k][i];
        end
      end
    end
  end

  assign count_o = count_q;
  assign lane_count_o = lane_count_q;

  `FTB_ASSERT(rays_range, event_i.rays <= 3'(NUM_LANES))
  `FTB_ASSERT(slots_range, 32'(event_i.slots_in_use) <= NUM_SLOTS)
  `FTB_ASSERT(bin_count_range,
              event_i.bin_aged || event_i.bin_early |-> 32'(event_i.bin_aged_count) <= BIN_DEPTH)
  `FTB_ASSERT(one_close_kind, !(event_i.bin_aged && event_i.bin_early))
  `FTB_ASSERT(no_clear_while_busy, clear_i |-> !busy_i)
  `FTB_ASSERT(peaks_fit,
              (count_q[PerfSlotsPeak] <= NUM_SLOTS) && (count_q[PerfBinPeak] <= BIN_DEPTH))
  `FTB_ASSERT(
      window_covers_issues,
      count_q[PerfEncWindow] >= count_q[PerfEncIssue] || (count_q[PerfEncIssue] > 32'hFFFF_0000))
  `FTB_ASSERT(issue_is_took, event_i.enc_issue == (event_i.enc_cycle == ENC_CYCLE_TOOK))
  `FTB_ASSERT(cause_known, event_i.enc_cycle <= ENC_CYCLE_EMPTY)
  `FTB_ASSERT(hinted_range, 32'(event_i.hinted) <= NUM_LANES)
  `FTB_ASSERT(skipped_needs_hinted, event_i.hinted == '0 |-> event_i.hint_skipped == '0)
  `FTB_ASSERT(
      skipped_per_ray,
      (event_i.hint_skipped >= SKIP_W'(event_i.hinted)) && (event_i.hint_skipped <= SKIP_W'(event_i.hinted) * SKIP_W'((1 << FIX_W) - 1)))
  `FTB_ASSERT(proposal_is_issue, event_i.mlp_issue_proposal |-> event_i.mlp_issue)
  `FTB_ASSERT(hint_counts_clear,
              clear_i |=> (count_q[PerfHinted] == '0) && (count_q[PerfHintSkipped] == '0))
  `FTB_ASSERT_KNOWN(event_known, event_i)

endmodule
