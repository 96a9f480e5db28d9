`timescale 1ns / 1ps

module tb_job_perf;
  import ftb_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  localparam int unsigned NumCounters = 28;
  localparam int unsigned NumLaneCounters = 6;
  localparam int unsigned FirstCause = 17;
  localparam int unsigned Cycles = 40000;

  logic clear;
  logic busy;
  perf_event_t event_in;
  logic [NumCounters-1:0][APB_DATA_W-1:0] count;
  logic [NUM_LANES-1:0][NumLaneCounters-1:0][APB_DATA_W-1:0] lane_count;

  ftb_job_perf u_dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .clear_i(clear),
      .busy_i (busy),
      .event_i     (event_in),
      .count_o     (count),
      .lane_count_o(lane_count)
  );

  // reference: the strobes of one cycle are counted at the next edge
  perf_event_t event_seen;
  logic busy_seen;
  longint unsigned expected[NumCounters];
  longint unsigned lane_expected[NUM_LANES][NumLaneCounters];
  // causes since the last issue, committed at the next one
  longint unsigned pending[5];
  longint unsigned windows_checked = 0;
  longint unsigned causes_seen[6] = '{default: 0};
  longint unsigned tiles_seen = 0;
  longint unsigned early_seen = 0;
  longint unsigned hinted_seen = 0;
  longint unsigned proposal_seen = 0;
  longint unsigned main_seen = 0;
  longint unsigned wraps_seen = 0;
  longint cycle = 0;
  longint first_issue = -1;
  int unsigned failures = 0;
  int unsigned clears = 0;

  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      if (clear) begin
        foreach (expected[i]) expected[i] = 0;
        foreach (lane_expected[k, i]) lane_expected[k][i] = 0;
        foreach (pending[c]) pending[c] = 0;
        first_issue = -1;
        clears++;
      end else begin
        expected[0]  += busy_seen;
        expected[1]  += event_seen.rays;
        expected[2]  += event_seen.emitted;
        expected[3]  += event_seen.mlp_issue;
        expected[4]  += event_seen.composited;
        expected[5]  += event_seen.squashed;
        expected[6]  += event_seen.enc_issue;
        expected[8]  += event_seen.mlp_stall;
        expected[9]  += event_seen.segment;
        expected[10] += event_seen.slots_in_use;
        if (event_seen.slots_in_use > expected[11]) expected[11] = event_seen.slots_in_use;
        expected[12] += event_seen.bin_full;
        expected[13] += event_seen.bin_aged;
        expected[23] += event_seen.bin_early;
        if ((event_seen.bin_aged || event_seen.bin_early) && event_seen.bin_aged_count > expected[14])
          expected[14] = event_seen.bin_aged_count;
        expected[15] += event_seen.terminated;
        expected[16] += event_seen.term_last;
        expected[22] += event_seen.tile_written;
        expected[24] += event_seen.hinted;
        expected[25] += event_seen.hint_skipped;
        // PERF_PROPOSAL and PERF_MAIN split the request handshakes by head
        if (event_seen.mlp_issue && event_seen.mlp_issue_proposal) expected[26]++;
        if (event_seen.mlp_issue && !event_seen.mlp_issue_proposal) expected[27]++;
        if (expected[25] >= 64'h1_0000_0000) begin
          expected[25] -= 64'h1_0000_0000;
          wraps_seen++;
        end
        if (event_seen.enc_issue) begin
          if (first_issue < 0) first_issue = cycle;
          expected[7] = cycle - first_issue + 1;
          foreach (pending[c]) expected[FirstCause+c] += pending[c];
          foreach (pending[c]) pending[c] = 0;
        end else if (first_issue >= 0) begin
          pending[int'(event_seen.enc_cycle)-1]++;
        end
        if (busy_seen)
          for (int k = 0; k < NUM_LANES; k++) begin
            lane_expected[k][int'(event_seen.lane[k].cycle)]++;
            lane_expected[k][4] += event_seen.lane[k].points;
            lane_expected[k][5] += event_seen.lane[k].skips;
          end
      end
      event_seen = event_in;
      busy_seen  = busy;
    end
  end

  // compare after the edge has settled
  always @(negedge clk) begin
    longint unsigned cause_sum;
    longint unsigned state_sum;
    if (rst_n) begin
      for (int i = 0; i < NumCounters; i++)
        if (count[i] !== 32'(expected[i])) begin
          failures++;
          if (failures < 20)
            $error("cycle %0d: counter %0d is %0d, expected %0d", cycle, i, count[i], expected[i]);
        end
      for (int k = 0; k < NUM_LANES; k++)
        for (int i = 0; i < NumLaneCounters; i++)
          if (lane_count[k][i] !== 32'(lane_expected[k][i])) begin
            failures++;
            if (failures < 20)
              $error("cycle %0d: lane %0d counter %0d is %0d, expected %0d", cycle, k, i, lane_count[k][i],
                     lane_expected[k][i]);
          end

      // the causes and the issues make up the window, the lane states make up the cycles
      cause_sum = count[6];
      for (int c = 0; c < 5; c++) cause_sum += count[FirstCause+c];
      if (32'(cause_sum) !== count[7]) begin
        failures++;
        if (failures < 20) $error("cycle %0d: issue and causes %0d, window %0d", cycle, cause_sum, count[7]);
      end
      if (count[7] != 0) windows_checked++;
      for (int k = 0; k < NUM_LANES; k++) begin
        state_sum = 0;
        for (int i = 0; i < 4; i++) state_sum += lane_count[k][i];
        if (32'(state_sum) !== count[0]) begin
          failures++;
          if (failures < 20) $error("cycle %0d: lane %0d states %0d, cycles %0d", cycle, k, state_sum, count[0]);
        end
      end
    end
  end

  // frames of random length with random strobes, clears only while not busy
  // as in the job unit, FRAME_BUSY rises in the cycle after the start
  always @(negedge clk) begin
    int unsigned close_kind;
    if (clear) busy = 1'b1;
    else if (busy && ($urandom % 3000 == 0)) busy = 1'b0;
    clear = !busy && ($urandom % 200 == 0);
    event_in                = '0;
    event_in.rays           = 3'($urandom % (NUM_LANES + 1));
    event_in.emitted        = $urandom % 2;
    event_in.mlp_issue      = $urandom % 2;
    event_in.mlp_issue_proposal = event_in.mlp_issue && ($urandom % 3 == 0);
    proposal_seen += event_in.mlp_issue_proposal;
    main_seen += event_in.mlp_issue && !event_in.mlp_issue_proposal;
    event_in.mlp_stall      = ($urandom % 5) == 0;
    event_in.composited     = $urandom % 2;
    event_in.squashed       = SQUASH_CNT_W'($urandom % (SEG_MAX + 3));
    event_in.segment        = ($urandom % 4) == 0;
    event_in.slots_in_use   = ($urandom % 50 == 0) ? (SLOT_W + 1)'($urandom % (NUM_SLOTS + 1))
                                                   : (SLOT_W + 1)'($urandom % 64);
    event_in.bin_full       = ($urandom % 7) == 0;
    // the binner closes at most one bin by age or early in a cycle
    close_kind              = $urandom % 9;
    event_in.bin_aged       = close_kind == 0;
    event_in.bin_early      = close_kind == 1;
    event_in.bin_aged_count = ($clog2(BIN_DEPTH + 1))'($urandom % (BIN_DEPTH + 1));
    event_in.terminated     = ($urandom % 11) == 0;
    event_in.term_last      = ($urandom % 13) == 0;
    event_in.tile_written   = ($urandom % 5) == 0;
    // issues come in runs and gaps, so that some frames end on a gap
    event_in.enc_cycle      = ($urandom % 3 == 0) ? ENC_CYCLE_TOOK : enc_cycle_e'(1 + $urandom % 5);
    if (cycle % 1000 > 700) event_in.enc_cycle = enc_cycle_e'(1 + $urandom % 5);
    event_in.enc_issue      = event_in.enc_cycle == ENC_CYCLE_TOOK;
    causes_seen[int'(event_in.enc_cycle)]++;
    tiles_seen += event_in.tile_written;
    // hit rays started past grid point 0, each with a k0 of 1 to 2^24 - 1, some near the top
    event_in.hinted = (LANE_W + 1)'($urandom % (NUM_LANES + 1));
    for (int k = 0; k < int'(event_in.hinted); k++)
      event_in.hint_skipped += ($urandom % 4 == 0) ? SKIP_W'((1 << FIX_W) - 1 - ($urandom % 16))
                                                   : SKIP_W'(1 + $urandom % 300);
    hinted_seen += event_in.hinted;
    early_seen += event_in.bin_early;
    for (int k = 0; k < NUM_LANES; k++) begin
      event_in.lane[k].cycle  = lane_cycle_e'($urandom % 4);
      event_in.lane[k].points = LANE_EVENT_W'($urandom);
      event_in.lane[k].skips  = LANE_EVENT_W'($urandom);
    end
  end

  initial begin
    busy = 1'b0;
    clear = 1'b0;
    event_in = '0;
    event_seen = '0;
    busy_seen = 1'b0;
    foreach (expected[i]) expected[i] = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (Cycles) @(negedge clk);
    if (clears < 5) $error("only %0d frame starts", clears);
    else if (windows_checked == 0) $error("no encoder window was checked");
    else if (0 inside {causes_seen}) $error("an encoder cause was never driven");
    else if (tiles_seen == 0) $error("no tile was written");
    else if (early_seen == 0) $error("no bin closed early");
    else if (hinted_seen == 0) $error("no hinted ray was counted");
    else if (proposal_seen == 0 || main_seen == 0) $error("a request head was never driven");
    else if (wraps_seen == 0) $error("PERF_HINT_SKIPPED never wrapped");
    else if (failures == 0) $display("PASS tb_job_perf after %0d frame starts", clears);
    else $error("FAIL tb_job_perf: %0d mismatches", failures);
    $finish;
  end

endmodule
