`timescale 1ns / 1ps

module tb_job_perf;
  import ftb_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  localparam int unsigned NumCounters = 17;
  localparam int unsigned Cycles = 40000;

  logic clear;
  logic busy;
  perf_event_t event_in;
  logic [NumCounters-1:0][APB_DATA_W-1:0] count;

  ftb_job_perf u_dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .clear_i(clear),
      .busy_i (busy),
      .event_i(event_in),
      .count_o(count)
  );

  // reference: the strobes of one cycle are counted at the next edge
  perf_event_t event_seen;
  logic busy_seen;
  longint unsigned expected[NumCounters];
  longint cycle = 0;
  longint first_issue = -1;
  int unsigned failures = 0;
  int unsigned clears = 0;

  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      if (clear) begin
        foreach (expected[i]) expected[i] = 0;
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
        if (event_seen.bin_aged && event_seen.bin_aged_count > expected[14])
          expected[14] = event_seen.bin_aged_count;
        expected[15] += event_seen.terminated;
        expected[16] += event_seen.term_last;
        if (event_seen.enc_issue) begin
          if (first_issue < 0) first_issue = cycle;
          expected[7] = cycle - first_issue + 1;
        end
      end
      event_seen = event_in;
      busy_seen  = busy;
    end
  end

  // compare after the edge has settled
  always @(negedge clk) begin
    if (rst_n)
      for (int i = 0; i < NumCounters; i++)
        if (count[i] !== 32'(expected[i])) begin
          failures++;
          if (failures < 20)
            $error("cycle %0d: counter %0d is %0d, expected %0d", cycle, i, count[i], expected[i]);
        end
  end

  // frames of random length with random strobes, clears only while not busy
  // as in the job unit, FRAME_BUSY rises in the cycle after the start
  always @(negedge clk) begin
    if (clear) busy = 1'b1;
    else if (busy && ($urandom % 3000 == 0)) busy = 1'b0;
    clear = !busy && ($urandom % 200 == 0);
    event_in                = '0;
    event_in.rays           = 3'($urandom % (NUM_LANES + 1));
    event_in.emitted        = $urandom % 2;
    event_in.enc_issue      = ($urandom % 3) == 0;
    event_in.mlp_issue      = $urandom % 2;
    event_in.mlp_stall      = ($urandom % 5) == 0;
    event_in.composited     = $urandom % 2;
    event_in.squashed       = SQUASH_CNT_W'($urandom % (SEG_MAX + 3));
    event_in.segment        = ($urandom % 4) == 0;
    event_in.slots_in_use   = ($urandom % 50 == 0) ? (SLOT_W + 1)'($urandom % (NUM_SLOTS + 1))
                                                   : (SLOT_W + 1)'($urandom % 64);
    event_in.bin_full       = ($urandom % 7) == 0;
    event_in.bin_aged       = ($urandom % 9) == 0;
    event_in.bin_aged_count = ($clog2(BIN_DEPTH + 1))'($urandom % (BIN_DEPTH + 1));
    event_in.terminated     = ($urandom % 11) == 0;
    event_in.term_last      = ($urandom % 13) == 0;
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
    else if (failures == 0) $display("PASS tb_job_perf after %0d frame starts", clears);
    else $error("FAIL tb_job_perf: %0d mismatches", failures);
    $finish;
  end

endmodule
