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
    input logic    [BRICK_W-1:0] watch_i,
    input sample_t               mask_i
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
      .perf_early_o     (),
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

  // opening order as the induction sees it: the oldest entry, the queue, then the entry
  // waiting to enter, each with its deadline counted from now
  localparam int unsigned StampW = $clog2(AgeLimit) + 1;
  localparam int unsigned OrderDepth = 2 ** $clog2(NumBins + AgeLimit / BinDepth);
  localparam int unsigned OrderPtrW = $clog2(OrderDepth);
  localparam int unsigned OrderCountW = $clog2(OrderDepth + 1);

  typedef struct packed {
    logic [BRICK_W-1:0] brick;
    logic [StampW-1:0]  deadline;
  } order_entry_t;

  order_entry_t [ OrderDepth-1:0] order_mem;
  order_entry_t                   oldest;
  order_entry_t                   pending;
  logic         [  OrderPtrW-1:0] order_rd;
  logic         [  OrderPtrW-1:0] order_wr;
  logic         [OrderCountW-1:0] order_count;
  logic         [     StampW-1:0] queue_left      [OrderDepth];
  logic         [     StampW-1:0] oldest_left;
  logic         [     StampW-1:0] pending_left;
  logic         [     StampW-1:0] watch_left;
  logic                           queue_in_window;
  logic                           queue_rising;
  logic                           watch_listed;

  for (genvar i = 0; i < OrderDepth; i++) begin : g_order
    assign order_mem[i] = u_binner.u_open_order.g_flops.mem_q[i];
  end

  assign order_rd     = u_binner.u_open_order.g_flops.rd_ptr_q;
  assign order_wr     = u_binner.u_open_order.g_flops.wr_ptr_q;
  assign order_count  = u_binner.u_open_order.g_flops.count_q;
  assign oldest       = u_binner.oldest_q;
  assign pending      = u_binner.open_entry_q;
  assign oldest_left  = oldest.deadline - u_binner.now_q;
  assign pending_left = pending.deadline - u_binner.now_q;
  assign watch_left   = u_binner.deadline_q[watch_q] - u_binner.now_q;

  always_comb begin
    queue_in_window = 1'b1;
    queue_rising    = 1'b1;
    watch_listed    = 1'b0;
    for (int i = 0; i < OrderDepth; i++) begin
      order_entry_t entry;
      entry         = order_mem[OrderPtrW'(order_rd+OrderPtrW'(i))];
      queue_left[i] = entry.deadline - u_binner.now_q;
      if (32'(i) < 32'(order_count)) begin
        queue_in_window &= queue_left[i] >= 1 && 32'(queue_left[i]) <= AgeLimit - 2;
        if (i > 0) begin
          queue_rising &= queue_left[i] > queue_left[i-1];
        end
        watch_listed |= entry.brick == watch_q && entry.deadline == u_binner.deadline_q[watch_q];
      end
    end
    if (u_binner.oldest_valid_q && oldest.brick == watch_q
        && oldest.deadline == u_binner.deadline_q[watch_q]) begin
      watch_listed = 1'b1;
    end
    if (u_binner.open_push_q && pending.brick == watch_q
        && pending.deadline == u_binner.deadline_q[watch_q]) begin
      watch_listed = 1'b1;
    end
  end

  // helpers for the induction
  order_pointers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      order_wr == OrderPtrW'(order_rd + OrderPtrW'(order_count)));
  order_queue_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_in_window);
  order_queue_rising :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_rising);
  order_oldest_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_binner.oldest_valid_q || 32'(oldest_left) <= AgeLimit - 1);
  order_oldest_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_binner.oldest_valid_q || order_count == '0 || oldest_left < queue_left[0]);
  order_pending_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_binner.open_push_q || 32'(pending_left) == AgeLimit - 1);
  order_pending_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_binner.open_push_q || order_count == '0
      || queue_left[OrderPtrW'(order_count - 1'b1)] < pending_left);
  order_pending_after_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_binner.open_push_q || !u_binner.oldest_valid_q || oldest_left < pending_left);
  watch_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !watch_open || watch_listed);
  watch_age_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !watch_open || 32'(age_q) + 32'(watch_left) == AgeLimit);

  // every bin flushes within its age bound
  bin_age :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !watch_open || 32'(age_q) <= AgeLimit);

  // The head bit stays with its sample. Every sample's head is the parity of its other fields
  // under a mask chosen at reset, so a head that is lost or moved to another sample breaks the
  // relation for some mask. Words of the store and the output queue that were never written
  // are taken to hold it too, so a read of such a word is not caught here.
  localparam int unsigned OutDepth = 4;
  localparam int unsigned RamDepth = NumBins * (2 ** $clog2(BinDepth));

  sample_t mask_q;
  sample_t mask;
  sample_t ram_word  [RamDepth];
  sample_t out_word  [OutDepth];
  logic    words_related;

  function automatic logic related(sample_t word, sample_t key);
    sample_t fields;
    fields      = word;
    fields.head = 1'b0;
    return word.head == ^(fields & key);
  endfunction

  always_ff @(posedge clk_i) begin
    if (!started_q) begin
      mask_q <= mask_i;
    end
  end

  assign mask = started_q ? mask_q : mask_i;

  for (genvar i = 0; i < RamDepth; i++) begin : g_ram_word
    assign ram_word[i] = u_binner.u_store.g_array.mem[i];
  end

  for (genvar i = 0; i < OutDepth; i++) begin : g_out_word
    assign out_word[i] = sample_t'(u_binner.u_out.g_flops.mem_q[i]);
  end

  always_comb begin
    words_related = related(u_binner.u_store.g_array.rdata_q, mask)
        && related(u_binner.u_store.g_out_reg.out_q, mask);
    for (int i = 0; i < RamDepth; i++) begin
      words_related &= related(ram_word[i], mask);
    end
    for (int i = 0; i < OutDepth; i++) begin
      words_related &= related(out_word[i], mask);
    end
  end

  always_comb begin
    if (!started_q) begin
      assume (words_related);
    end
    if (in_valid_i) begin
      assume (related(in_i, mask));
    end
  end

  head_with_sample :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !out_valid || related(out_sample, mask));
  head_words :
  assert property (@(posedge clk_i) disable iff (!rst_ni) words_related);
  head_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_binner.wr_valid_q || related(u_binner.wr_data_q, mask));
  reach_head :
  cover property (@(posedge clk_i) disable iff (!rst_ni) out_valid && out_sample.head);

  reach_age_close :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      watch_open && 32'(age_q) == AgeLimit && u_binner.age_close);
  reach_early_close :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      watch_open && u_binner.early_close && u_binner.oldest_q.brick == watch_q);

endmodule
