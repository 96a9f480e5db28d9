// behavioural binner for running the testbench without the design
module ftb_binner
  import ftb_pkg::*;
#(
    parameter int unsigned NumBins    = NUM_BINS,
    parameter int unsigned BinDepth   = BIN_DEPTH,
    parameter int unsigned AgeLimit   = AGE_LIMIT,
    parameter int unsigned OutLatency = 2,
    parameter int unsigned PerfDelay  = 1
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         in_valid_i,
    output logic                         in_ready_o,
    input  sample_t                      in_i,
    output logic                         out_valid_o,
    input  logic                         out_ready_i,
    output sample_t                      out_o,
    output logic                         idle_o,
    output logic                         perf_full_o,
    output logic                         perf_aged_o,
    output logic                         perf_early_o,
    output logic [$clog2(BinDepth+1)-1:0] perf_aged_count_o
);

  sample_t store[NumBins][$];
  int bin_brick[NumBins];
  longint bin_open[NumBins];
  longint bin_close[NumBins];
  int brick_bin[NUM_BRICKS];
  int free_list[$];
  int open_order[$];
  int close_order[$];
  longint cycle;
  int held;
  int perf_full_due[longint];
  int perf_aged_due[longint];
  int perf_early_due[longint];

  logic [NUM_BRICKS-1:0] joinable;
  logic free_any;
  logic early_close;
  bit early_next;
  int closed_left;

  function automatic int brick_of(sample_t s);
    return int'(s.pos[0][23:22]) + 4 * int'(s.pos[1][23:22]) + 16 * int'(s.pos[2][23:22]);
  endfunction

  assign in_ready_o = joinable[brick_of(in_i)] || free_any;

  // aged: 0 full, 1 by age, 2 early
  task automatic close_bin(int bin, int aged);
    brick_bin[bin_brick[bin]] = -1;
    foreach (open_order[i]) begin
      if (open_order[i] == bin) begin
        open_order.delete(i);
        break;
      end
    end
    bin_close[bin] = cycle;
    close_order.push_back(bin);
    if (aged == 1) perf_aged_due[cycle+PerfDelay] = store[bin].size();
    else if (aged == 2) perf_early_due[cycle+PerfDelay] = store[bin].size();
    else perf_full_due[cycle+PerfDelay] = 1;
  endtask

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      foreach (store[b]) store[b].delete();
      free_list.delete();
      for (int b = 0; b < NumBins; b++) free_list.push_back(b);
      foreach (brick_bin[b]) brick_bin[b] = -1;
      open_order.delete();
      close_order.delete();
      perf_full_due.delete();
      perf_aged_due.delete();
      perf_early_due.delete();
      cycle = 0;
      held = 0;
      joinable <= '0;
      free_any <= 1'b1;
      early_close <= 1'b0;
      out_valid_o <= 1'b0;
      out_o <= '0;
      idle_o <= 1'b1;
      perf_full_o <= 1'b0;
      perf_aged_o <= 1'b0;
      perf_early_o <= 1'b0;
      perf_aged_count_o <= '0;
    end else begin
      // output handshake
      if (out_valid_o && out_ready_i) begin
        automatic int bin = close_order[0];
        void'(store[bin].pop_front());
        held--;
        if (store[bin].size() == 0) begin
          void'(close_order.pop_front());
          free_list.push_back(bin);
        end
      end

      // age or early close of the oldest open bin
      if (open_order.size() > 0 && cycle - bin_open[open_order[0]] >= AgeLimit) close_bin(open_order[0], 1);
      else if (early_close) close_bin(open_order[0], 2);

      // insert
      if (in_valid_i && in_ready_o) begin
        automatic int brick = brick_of(in_i);
        automatic int bin = brick_bin[brick];
        if (bin < 0) begin
          bin = free_list.pop_front();
          bin_brick[bin] = brick;
          bin_open[bin] = cycle;
          brick_bin[brick] = bin;
          open_order.push_back(bin);
        end
        store[bin].push_back(in_i);
        held++;
        if (store[bin].size() == BinDepth) close_bin(bin, 0);
      end

      // state seen in the next cycle; a bin closes early once at most OutLatency samples of
      // closed bins are left and the output was ready
      cycle++;
      closed_left = 0;
      foreach (close_order[i]) closed_left += store[close_order[i]].size();
      early_next = out_ready_i && closed_left <= OutLatency && open_order.size() > 0
          && cycle - bin_open[open_order[0]] >= 3 && cycle - bin_open[open_order[0]] < AgeLimit;
      early_close <= early_next;
      for (int b = 0; b < NUM_BRICKS; b++) begin
        joinable[b] <= brick_bin[b] >= 0 && cycle - bin_open[brick_bin[b]] < AgeLimit
            && !(early_next && open_order[0] == brick_bin[b]);
      end
      free_any <= free_list.size() > 0;
      idle_o <= held == 0;
      if (close_order.size() > 0 && cycle >= bin_close[close_order[0]] + OutLatency) begin
        out_valid_o <= 1'b1;
        out_o <= store[close_order[0]][0];
      end else begin
        out_valid_o <= 1'b0;
      end
      perf_full_o <= perf_full_due.exists(cycle);
      perf_aged_o <= perf_aged_due.exists(cycle);
      perf_early_o <= perf_early_due.exists(cycle);
      perf_aged_count_o <= perf_aged_due.exists(cycle) ? perf_aged_due[cycle]
          : perf_early_due.exists(cycle) ? perf_early_due[cycle] : 0;
    end
  end

endmodule
