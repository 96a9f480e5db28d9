`include "ftb_assert.svh"

module ftb_binner
  import ftb_pkg::*;
#(
    parameter  int unsigned NumBins  = NUM_BINS,
    parameter  int unsigned BinDepth = BIN_DEPTH,
    parameter  int unsigned AgeLimit = AGE_LIMIT,
    localparam int unsigned CountW   = $clog2(BinDepth + 1)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 in_valid_i,
    output logic                 in_ready_o,
    input  sample_t              in_i,
    output logic                 out_valid_o,
    input  logic                 out_ready_i,
    output sample_t              out_o,
    output logic                 idle_o,
    output logic                 open_held_o,
    output logic                 draining_o,
    output logic                 perf_full_o,
    output logic                 perf_aged_o,
    output logic                 perf_early_o,
    output logic    [CountW-1:0] perf_aged_count_o
);

  localparam int unsigned BinW = $clog2(NumBins);
  localparam int unsigned IdxW = $clog2(BinDepth);
  localparam int unsigned ListW = $clog2(NumBins + 1);
  localparam int unsigned RamDepth = NumBins * (2 ** IdxW);
  localparam int unsigned AddrW = $clog2(RamDepth);
  localparam int unsigned BrickAxisW = $clog2(BRICK_DIM);
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned HeldW = $clog2(NumBins * BinDepth + OutDepth + 1);

  // stamps are compared for equality only, so one bit above the age limit avoids aliasing
  localparam int unsigned StampW = $clog2(AgeLimit) + 1;
  localparam logic [StampW-1:0] AgeStamp = StampW'(AgeLimit);

  // every open bin has one live entry in the opening order, and a bin that closed full
  // leaves a stale one behind for at most AgeLimit cycles, so the stale entries are bounded
  // by the samples of that window; the depth is rounded up to a power of two so that the
  // read pointer covers exactly the array
  localparam int unsigned OpenBound = NumBins + AgeLimit / BinDepth;
  localparam int unsigned OpenDepth = 2 ** $clog2(OpenBound);

  localparam logic [IdxW-1:0] LastIdx = IdxW'(BinDepth - 1);

  typedef struct packed {
    logic            open;
    logic [BinW-1:0] bin;
    logic [IdxW-1:0] count;
  } brick_entry_t;

  typedef struct packed {
    logic [BRICK_W-1:0] brick;
    logic [StampW-1:0]  deadline;
  } open_entry_t;

  typedef struct packed {
    logic [BinW-1:0] bin;
    logic [IdxW-1:0] last;
  } closed_entry_t;

  typedef struct packed {
    logic            last;
    logic [BinW-1:0] bin;
  } read_tag_t;

  if (NumBins < 2 || BinDepth < 2 || AgeLimit < 4) begin : g_param_check
    $fatal(1, "NumBins and BinDepth must be at least 2, AgeLimit at least 4");
  end

  // brick table and time base
  brick_entry_t brick_q[NUM_BRICKS];
  logic [StampW-1:0] deadline_q[NUM_BRICKS];
  logic [StampW-1:0] now_q;

  // free list
  logic [BinW-1:0] free_q[NumBins];
  logic [BinW-1:0] free_rd_q;
  logic [BinW-1:0] free_wr_q;
  logic [ListW-1:0] free_count_q;
  logic [BinW-1:0] free_head;

  // oldest open bin
  open_entry_t open_head;
  logic open_head_valid;
  logic open_push_q;
  open_entry_t open_entry_q;
  logic open_push_ready;
  logic [$clog2(OpenDepth+1)-1:0] open_count;
  open_entry_t oldest_q;
  logic oldest_valid_q;
  brick_entry_t oldest_entry;
  logic oldest_live;
  logic oldest_due;
  logic oldest_pop;
  logic age_close;
  logic early_room;
  logic early_close;
  logic oldest_close;
  logic out_ready_q;

  // insert
  logic [BRICK_W-1:0] in_brick;
  brick_entry_t in_entry;
  logic close_hit;
  logic join_ok;
  logic in_take;
  logic in_join;
  logic open_new;
  logic fill;
  logic wr_valid_q;
  logic [AddrW-1:0] wr_addr_q;
  sample_t wr_data_q;

  // closed bins in close order
  closed_entry_t closed_q[NumBins];
  logic [BinW-1:0] closed_rd_q;
  logic [BinW-1:0] closed_wr_q;
  logic [ListW-1:0] closed_count_q;
  logic [BinW-1:0] closed_wr_next;
  closed_entry_t closed_head_q;
  closed_entry_t closed_second;
  closed_entry_t push_first;
  closed_entry_t push_second;
  closed_entry_t load_entry;
  closed_entry_t head_next;
  logic closed_any;
  logic oldest_closed_q;
  logic early_closed_q;
  closed_entry_t oldest_entry_q;
  logic [CountW-1:0] aged_count_q;
  logic full_q;
  closed_entry_t full_entry_q;

  // drain
  logic cur_valid_q;
  logic [BinW-1:0] cur_bin_q;
  logic [IdxW-1:0] cur_idx_q;
  logic [IdxW-1:0] cur_last_q;
  logic cur_at_last_q;
  logic cur_near_last_q;
  logic [IdxW-1:0] cur_left;
  logic [AddrW-1:0] rd_addr_d;
  logic [AddrW-1:0] rd_addr_q;
  logic read_credit;
  logic rd_issue;
  logic rd_done;
  logic cur_free;
  logic closed_pop;
  logic read_q;
  logic read2_q;
  read_tag_t read_tag_q;
  read_tag_t read_tag2_q;
  sample_t ram_rdata;
  logic out_push_ready;
  logic [OutCountW-1:0] out_count;
  read_tag_t out_tag;
  logic out_push;
  logic out_buffered;
  read_tag_t buffer_tag;
  sample_t buffer_sample;
  logic free_push;

  logic [HeldW-1:0] held_q;
  logic held_in_q;
  logic held_out_q;

  function automatic logic [BinW-1:0] next_bin(logic [BinW-1:0] ptr);
    return (32'(ptr) == NumBins - 1) ? '0 : ptr + 1'b1;
  endfunction

  // brick lookup
  assign in_brick = {
    in_i.pos[2][FIX_W-1-:BrickAxisW],
    in_i.pos[1][FIX_W-1-:BrickAxisW],
    in_i.pos[0][FIX_W-1-:BrickAxisW]
  };
  assign in_entry = brick_q[in_brick];

  // age check on the oldest open bin, skipping one stale entry a cycle
  assign oldest_entry = brick_q[oldest_q.brick];
  assign oldest_live = oldest_valid_q && oldest_entry.open && (deadline_q[oldest_q.brick] == oldest_q.deadline);
  assign oldest_due = oldest_q.deadline == now_q;
  assign age_close = oldest_live && oldest_due;

  // early close of the oldest open bin while the encoder was ready and the drain is down to
  // its last two reads with no closed bin behind them, so that the next bin's first read
  // follows without a gap; the terms are registers, to keep the insert decision short
  assign early_room = out_ready_q && !closed_any && (!cur_valid_q || cur_near_last_q);
  assign early_close = oldest_live && !oldest_due && early_room;
  assign oldest_close = age_close || early_close;
  assign oldest_pop = oldest_valid_q && (!oldest_live || oldest_due || early_room);

  // insert decision
  assign close_hit = oldest_close && (oldest_q.brick == in_brick);
  assign join_ok = in_entry.open && !close_hit;
  assign in_ready_o = (free_count_q != '0) || join_ok;
  assign in_take = in_valid_i && in_ready_o;
  assign in_join = in_take && join_ok;
  assign open_new = in_take && !join_ok;
  assign fill = in_join && (in_entry.count == LastIdx);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < NUM_BRICKS; k++) begin
        brick_q[k]    <= '0;
        deadline_q[k] <= '0;
      end
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
      if (oldest_close) begin
        brick_q[oldest_q.brick].open <= 1'b0;
      end
      if (in_join) begin
        brick_q[in_brick].count <= in_entry.count + 1'b1;
      end
      if (fill) begin
        brick_q[in_brick].open <= 1'b0;
      end
      // an opening wins over the close of the same brick's old bin
      if (open_new) begin
        brick_q[in_brick].open  <= 1'b1;
        brick_q[in_brick].bin   <= free_head;
        brick_q[in_brick].count <= IdxW'(1);
        deadline_q[in_brick]    <= now_q + AgeStamp;
      end
    end
  end

  // sample write, one cycle after the handshake
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
    end else begin
      wr_valid_q <= in_take;
    end
  end

  // the address loads every cycle and is used only with wr_valid_q, so that it does not feed
  // back on itself through the store's address pins
  always_ff @(posedge clk_i) begin
    wr_addr_q <= join_ok ? AddrW'({in_entry.bin, in_entry.count}) : AddrW'({free_head, IdxW'(0)});
    if (in_take) begin
      wr_data_q <= in_i;
    end
  end

  // free list
  assign free_head = free_q[free_rd_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int b = 0; b < NumBins; b++) begin
        free_q[b] <= BinW'(b);
      end
      free_rd_q    <= '0;
      free_wr_q    <= '0;
      free_count_q <= ListW'(NumBins);
    end else begin
      if (open_new) begin
        free_rd_q <= next_bin(free_rd_q);
      end
      if (free_push) begin
        free_q[free_wr_q] <= out_tag.bin;
        free_wr_q <= next_bin(free_wr_q);
      end
      free_count_q <= free_count_q + ListW'(free_push) - ListW'(open_new);
    end
  end

  // opening order, entered a cycle after the opening
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_push_q <= 1'b0;
    end else begin
      open_push_q <= open_new;
    end
  end

  always_ff @(posedge clk_i) begin
    if (open_new) begin
      open_entry_q <= '{brick: in_brick, deadline: now_q + AgeStamp};
    end
  end

  ftb_fifo #(
      .Width($bits(open_entry_t)),
      .Depth(OpenDepth)
  ) u_open_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (open_push_q),
      .in_ready_o (open_push_ready),
      .in_i       (open_entry_q),
      .out_valid_o(open_head_valid),
      .out_ready_i(!oldest_valid_q || oldest_pop),
      .out_o      (open_head),
      .count_o    (open_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      oldest_valid_q <= 1'b0;
      oldest_q       <= '0;
    end else if (!oldest_valid_q || oldest_pop) begin
      oldest_valid_q <= open_head_valid;
      oldest_q       <= open_head;
    end
  end

  // close events, registered before they enter the queue of closed bins
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      oldest_closed_q <= 1'b0;
      early_closed_q  <= 1'b0;
      oldest_entry_q  <= '0;
      aged_count_q    <= '0;
      full_q          <= 1'b0;
      full_entry_q    <= '0;
      out_ready_q     <= 1'b0;
    end else begin
      oldest_closed_q <= oldest_close;
      early_closed_q  <= early_close;
      aged_count_q    <= oldest_close ? CountW'(oldest_entry.count) : '0;
      full_q          <= fill;
      out_ready_q     <= out_ready_i;
      if (oldest_close) begin
        oldest_entry_q <= '{bin: oldest_entry.bin, last: oldest_entry.count - 1'b1};
      end
      if (fill) begin
        full_entry_q <= '{bin: in_entry.bin, last: LastIdx};
      end
    end
  end

  // closed bins, the oldest open one ahead of the full one of the same cycle
  assign closed_wr_next = next_bin(closed_wr_q);

  always_ff @(posedge clk_i) begin
    if (oldest_closed_q) begin
      closed_q[closed_wr_q] <= oldest_entry_q;
    end
    if (full_q) begin
      closed_q[oldest_closed_q?closed_wr_next : closed_wr_q] <= full_entry_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closed_rd_q    <= '0;
      closed_wr_q    <= '0;
      closed_count_q <= '0;
    end else begin
      if (oldest_closed_q && full_q) begin
        closed_wr_q <= next_bin(closed_wr_next);
      end else if (oldest_closed_q || full_q) begin
        closed_wr_q <= closed_wr_next;
      end
      if (closed_pop) begin
        closed_rd_q <= next_bin(closed_rd_q);
      end
      closed_count_q <= closed_count_q + ListW'(oldest_closed_q) + ListW'(full_q) - ListW'(closed_pop);
    end
  end

  // queue head
  // the head is kept in a register and only the entry behind it is read from the array, to
  // keep the array read out of the drain
  assign push_first  = oldest_closed_q ? oldest_entry_q : full_entry_q;
  assign push_second = full_entry_q;
  assign closed_any  = (closed_count_q != '0) || oldest_closed_q || full_q;
  assign load_entry  = (closed_count_q != '0) ? closed_head_q : push_first;

  always_comb begin
    if (32'(closed_count_q) >= 2) begin
      closed_second = closed_q[next_bin(closed_rd_q)];
    end else if (closed_count_q == ListW'(1)) begin
      closed_second = push_first;
    end else begin
      closed_second = push_second;
    end
  end

  assign head_next = closed_pop ? closed_second : load_entry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closed_head_q <= '0;
    end else begin
      closed_head_q <= head_next;
    end
  end

  // drain, reading ahead against the output buffer
  // the next bin is loaded from the queue head in the cycle the current one issues its last
  // read, so the store address and the tags come straight from registers
  assign read_credit = (out_count + OutCountW'(read_q) + OutCountW'(read2_q)) < OutCountW'(OutDepth);
  assign rd_issue = read_credit && cur_valid_q;
  assign rd_done = rd_issue && cur_at_last_q;
  assign cur_free = !cur_valid_q || rd_done;
  assign cur_left = cur_last_q - cur_idx_q;
  assign closed_pop = cur_free && closed_any;

  // store address, a copy of bin and index
  // the copy is built from the bin and index registers and updates on other conditions, so
  // that synthesis keeps it as a separate register that drives only the store
  always_comb begin
    rd_addr_d = AddrW'({cur_bin_q, cur_idx_q});
    if (closed_pop) begin
      rd_addr_d = AddrW'({load_entry.bin, IdxW'(0)});
    end else if (rd_issue && !cur_at_last_q) begin
      rd_addr_d = AddrW'({cur_bin_q, cur_idx_q + 1'b1});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q     <= 1'b0;
      cur_bin_q       <= '0;
      cur_idx_q       <= '0;
      cur_last_q      <= '0;
      cur_at_last_q   <= 1'b0;
      cur_near_last_q <= 1'b0;
      rd_addr_q       <= '0;
      read_q          <= 1'b0;
      read2_q         <= 1'b0;
    end else begin
      if (cur_free) begin
        cur_valid_q     <= closed_any;
        cur_bin_q       <= load_entry.bin;
        cur_idx_q       <= '0;
        cur_last_q      <= load_entry.last;
        cur_at_last_q   <= load_entry.last == '0;
        cur_near_last_q <= 32'(load_entry.last) <= 1;
      end else if (rd_issue) begin
        cur_valid_q     <= !rd_done;
        cur_idx_q       <= cur_idx_q + 1'b1;
        cur_at_last_q   <= (cur_idx_q + 1'b1) == cur_last_q;
        cur_near_last_q <= 32'(cur_left) <= 2;
      end
      rd_addr_q <= rd_addr_d;
      read_q <= rd_issue;
      read2_q <= read_q;
    end
  end

  always_ff @(posedge clk_i) begin
    read_tag_q  <= '{last: rd_done, bin: cur_bin_q};
    read_tag2_q <= read_tag_q;
  end

  ftb_ram_1r1w #(
      .Depth    (RamDepth),
      .Width    ($bits(sample_t)),
      .OutputReg(1)
  ) u_store (
      .clk_i  (clk_i),
      .re_i   (rd_issue),
      .raddr_i(rd_addr_q),
      .rdata_o(ram_rdata),
      .we_i   (wr_valid_q),
      .waddr_i(wr_addr_q),
      .wdata_i(wr_data_q)
  );

  // the store output is presented directly while the buffer is empty
  ftb_fifo #(
      .Width($bits(read_tag_t) + $bits(sample_t)),
      .Depth(OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (out_push),
      .in_ready_o (out_push_ready),
      .in_i       ({read_tag2_q, ram_rdata}),
      .out_valid_o(out_buffered),
      .out_ready_i(out_ready_i),
      .out_o      ({buffer_tag, buffer_sample}),
      .count_o    (out_count)
  );

  assign out_push = read2_q && (out_buffered || !out_ready_i);
  assign out_valid_o = out_buffered || read2_q;
  assign out_o = out_buffered ? buffer_sample : ram_rdata;
  assign out_tag = out_buffered ? buffer_tag : read_tag2_q;

  // a bin returns to the free list when its last sample leaves

  assign free_push = out_valid_o && out_ready_i && out_tag.last;

  // occupancy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q     <= '0;
      held_in_q  <= 1'b0;
      held_out_q <= 1'b0;
    end else begin
      held_in_q  <= in_take;
      held_out_q <= out_valid_o && out_ready_i;
      held_q     <= held_q + HeldW'(held_in_q) - HeldW'(held_out_q);
    end
  end

  // the count trails the handshakes by a cycle, which is made up here
  assign idle_o = held_in_q ? (held_out_q && held_q == '0) : (held_q == HeldW'(held_out_q));
  // status for the encoder cause counters
  always_comb begin
    open_held_o = 1'b0;
    for (int k = 0; k < NUM_BRICKS; k++) begin
      open_held_o |= brick_q[k].open;
    end
  end

  assign draining_o = closed_any || cur_valid_q || read_q || read2_q || out_buffered;

  assign perf_full_o = full_q;
  assign perf_aged_o = oldest_closed_q && !early_closed_q;
  assign perf_early_o = early_closed_q;
  assign perf_aged_count_o = aged_count_q;

  `FTB_ASSERT_HS(in_stable, in_valid_i, in_ready_o, in_i)
  `FTB_ASSERT_HS(out_stable, out_valid_o, out_ready_i, out_o)
  `FTB_ASSERT(in_ready_known, in_valid_i |-> !$isunknown(in_ready_o))
  `FTB_ASSERT_KNOWN(out_valid_known, out_valid_o)
  `FTB_ASSERT(out_known, out_valid_o |-> !$isunknown(out_o))
  `FTB_ASSERT_KNOWN(idle_known, idle_o)
  `FTB_ASSERT_KNOWN(status_known, {open_held_o, draining_o})
  `FTB_ASSERT(idle_holds_nothing, idle_o |-> !open_held_o && !draining_o)
  `FTB_ASSERT(open_order_room, open_new |-> open_push_ready)
  `FTB_ASSERT(open_order_bound, 32'(open_count) + 32'(oldest_valid_q) <= OpenBound)
  `FTB_ASSERT(read_after_write, rd_issue && wr_valid_q |-> rd_addr_q != wr_addr_q)
  `FTB_ASSERT(rd_addr_match, cur_valid_q |-> rd_addr_q == AddrW'({cur_bin_q, cur_idx_q}))
  `FTB_ASSERT(closed_head_mirror, closed_count_q != '0 |-> closed_head_q == closed_q[closed_rd_q])
  `FTB_ASSERT(cur_at_last_match, cur_valid_q |-> cur_at_last_q == (cur_idx_q == cur_last_q))
  `FTB_ASSERT(cur_near_last_match, cur_valid_q |-> cur_near_last_q == (32'(cur_left) <= 1))
  `FTB_ASSERT(early_after_ready, early_close |-> out_ready_q && !closed_any)
  `FTB_ASSERT(out_room, out_push |-> out_push_ready)
  `FTB_ASSERT(free_bound, 32'(free_count_q) <= NumBins)
  `FTB_ASSERT(closed_bound, 32'(closed_count_q) <= NumBins)
  `FTB_ASSERT(held_bound, 32'(held_q) <= NumBins * BinDepth + OutDepth)
  `FTB_ASSERT(open_needs_free, open_new |-> free_count_q != '0)
  `FTB_ASSERT(one_close_full, !(oldest_close && fill && oldest_entry.bin == in_entry.bin))
  `FTB_ASSERT(idle_empty, idle_o |-> !out_valid_o && closed_count_q == '0 && !cur_valid_q)
  `FTB_COVER(cover_age_and_full, age_close && fill)
  `FTB_COVER(cover_join_refused_by_age, in_take && close_hit && age_close)
  `FTB_COVER(cover_stall, in_valid_i && !in_ready_o)
  `FTB_COVER(cover_stale_skip, oldest_valid_q && !oldest_live)
  `FTB_COVER(cover_early_close, early_close)
  `FTB_COVER(cover_join_refused_by_early, in_take && close_hit && early_close)
  `FTB_COVER(cover_no_free, free_count_q == '0)

  // age bound, every open bin closes in its deadline cycle
  for (genvar k = 0; k < NUM_BRICKS; k++) begin : g_age_check
    `FTB_ASSERT(age_bound, brick_q[k].open |-> (deadline_q[k] - now_q) < AgeStamp)
  end

`ifndef FTB_NO_ASSERT
  // openings not yet popped from the opening order, kept for the checks only
  logic [$clog2(OpenDepth+3)-1:0] shadow_order_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_order_q <= '0;
    end else begin
      shadow_order_q <= shadow_order_q + $bits(shadow_order_q)'(open_new) -
          $bits(shadow_order_q)'(oldest_pop);
    end
  end

  `FTB_ASSERT(open_order_entries,
              32'(open_count) + 32'(oldest_valid_q) + 32'(open_push_q) == 32'(shadow_order_q))

  // bin ownership, kept for the checks only
  logic [NumBins-1:0] shadow_free_q;
  logic [NumBins-1:0] shadow_open_q;
  logic [BRICK_W-1:0] shadow_brick_q[NumBins];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_free_q <= '1;
      shadow_open_q <= '0;
      for (int b = 0; b < NumBins; b++) begin
        shadow_brick_q[b] <= '0;
      end
    end else begin
      if (open_new) begin
        shadow_free_q[free_head]  <= 1'b0;
        shadow_open_q[free_head]  <= 1'b1;
        shadow_brick_q[free_head] <= in_brick;
      end
      if (oldest_close) begin
        shadow_open_q[oldest_entry.bin] <= 1'b0;
      end
      if (fill) begin
        shadow_open_q[in_entry.bin] <= 1'b0;
      end
      if (free_push) begin
        shadow_free_q[out_tag.bin] <= 1'b1;
      end
    end
  end

  `FTB_ASSERT(free_pop_is_free, open_new |-> shadow_free_q[free_head])
  `FTB_ASSERT(free_push_once,
              free_push |-> !shadow_free_q[out_tag.bin] && !shadow_open_q[out_tag.bin])
  `FTB_ASSERT(free_count_match, 32'($countones(shadow_free_q)) == 32'(free_count_q))

  for (genvar k = 0; k < NUM_BRICKS; k++) begin : g_brick_check
    `FTB_ASSERT(
        brick_owns_bin,
        brick_q[k].open |-> shadow_open_q[brick_q[k].bin] && (shadow_brick_q[brick_q[k].bin] == k))
  end

  for (genvar b = 0; b < NumBins; b++) begin : g_bin_check
    `FTB_ASSERT(bin_has_brick,
                shadow_open_q[b] |-> brick_q[shadow_brick_q[b]].open && (brick_q[shadow_brick_q[b]].bin == b))
  end
`endif

endmodule
