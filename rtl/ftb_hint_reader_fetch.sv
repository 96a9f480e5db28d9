`include "ftb_assert.svh"

module ftb_hint_reader_fetch
  import ftb_pkg::*;
  import ftb_hint_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_cfg_t                  cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                        frame_start_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        tile_valid_i,
    output logic                        tile_ready_o,
    input  hint_tile_t                  tile_i,
    output logic                        ar_valid_o,
    input  logic                        ar_ready_i,
    output axi_addr_t                   ar_o,
    input  logic                        r_valid_i,
    output logic                        r_ready_o,
    input  axi_rdata_t                  r_i,
    output logic                        job_valid_o,
    input  logic                        job_ready_i,
    output hint_job_t                   job_o,
    input  logic                        read_i,
    input  logic       [HINT_BUF_W-1:0] read_addr_i,
    output logic       [AXI_DATA_W-1:0] read_data_o,
    output logic                        read_error_o,
    output logic                        idle_o
);

  localparam int unsigned RecW = $clog2(HINT_TILES_AHEAD);
  localparam int unsigned RecPtrW = RecW + 1;
  localparam int unsigned BufPtrW = HINT_BUF_W + 1;
  localparam int unsigned EdgeW = TILES_W + 1;
  localparam int unsigned PageBeatsW = 8;
  localparam int unsigned PageBeats = 4096 / HINT_TILE_BYTES;
  localparam int unsigned BeatShift = $clog2(HINT_TILE_BYTES);
  localparam int unsigned BurstCntW = $clog2(AXI_MAX_READS + 1) + 1;

  typedef enum logic [2:0] {
    FETCH_IDLE,
    FETCH_GEOM,
    FETCH_PLAN,
    FETCH_WAIT,
    FETCH_ADDR,
    FETCH_BURST
  } fetch_state_e;

  fetch_state_e                                          state_q;

  // work tile being issued
  hint_tile_t                                            tile_q;
  logic                                                  col_first_q;
  logic                                                  row_first_q;
  logic         [         TILES_W-1:0]                   col_start_q;
  logic         [         TILES_W-1:0]                   row_start_q;
  logic         [     HINT_SPAN_W-1:0]                   cols_q;
  logic         [     HINT_SPAN_W-1:0]                   rows_q;
  logic         [    HINT_BEATS_W-1:0]                   beats_q;
  logic         [       2*TILES_W-1:0]                   row_index_q;
  logic         [      AXI_ADDR_W-1:0]                   row_addr_q;
  logic         [      AXI_ADDR_W-1:0]                   burst_addr_q;
  logic         [     HINT_SPAN_W-1:0]                   beats_left_q;
  logic         [     HINT_SPAN_W-1:0]                   rows_left_q;

  // records of the work tiles in flight, in walk order
  hint_job_t    [HINT_TILES_AHEAD-1:0]                   rec_q;
  logic         [HINT_TILES_AHEAD-1:0][HINT_BEATS_W-1:0] rec_beats_q;
  logic         [HINT_TILES_AHEAD-1:0]                   rec_error_q;
  logic         [         RecPtrW-1:0]                   alloc_ptr_q;
  logic         [         RecPtrW-1:0]                   recv_ptr_q;
  logic         [         RecPtrW-1:0]                   pop_ptr_q;
  logic         [         BufPtrW-1:0]                   beat_alloc_q;
  logic         [         BufPtrW-1:0]                   beat_free_q;
  logic         [         BufPtrW-1:0]                   beats_used;
  logic                                                  rec_full;
  logic                                                  alloc;

  assign rec_full = (alloc_ptr_q - pop_ptr_q) == RecPtrW'(HINT_TILES_AHEAD);
  assign beats_used = beat_alloc_q - beat_free_q;
  assign alloc = (state_q == FETCH_WAIT) && !rec_full
      && ((BufPtrW + 1)'(beats_used) + (BufPtrW + 1)'(beats_q) <= (BufPtrW + 1)'(HINT_BUF_BEATS));

  assign tile_ready_o = state_q == FETCH_IDLE;

  // frame constants of the address, taken from registers so that the adders start at a flop
  logic [   TILES_W-1:0] width_q;
  logic [AXI_ADDR_W-1:0] base_q;
  logic [AXI_ADDR_W-1:0] stride_q;

  always_ff @(posedge clk_i) begin
    width_q  <= cfg_i.width_tiles;
    base_q   <= cfg_i.prev_hint_base;
    stride_q <= AXI_ADDR_W'(cfg_i.width_tiles) << BeatShift;
  end

  // window edges: one tile around the work tile, clipped to the image
  logic [  EdgeW-1:0] col_end;
  logic [  EdgeW-1:0] row_end;
  logic [  EdgeW-1:0] col_last;
  logic [  EdgeW-1:0] row_last;
  logic [TILES_W-1:0] col_start;
  logic [TILES_W-1:0] row_start;

  assign col_start = (tile_q.tx == '0) ? '0 : tile_q.tx - 1'b1;
  assign row_start = (tile_q.ty == '0) ? '0 : tile_q.ty - 1'b1;
  assign col_end = EdgeW'(tile_q.tx) + (EdgeW'(1) << tile_q.rate);
  assign row_end = EdgeW'(tile_q.ty) + (EdgeW'(1) << tile_q.rate);
  assign col_last = (col_end < EdgeW'(cfg_i.width_tiles)) ? col_end : EdgeW'(cfg_i.width_tiles) - 1'b1;
  assign row_last = (row_end < EdgeW'(cfg_i.height_tiles)) ? row_end : EdgeW'(cfg_i.height_tiles) - 1'b1;

  // bursts: a row of beats, cut at the 4 KiB page
  logic [PageBeatsW:0] page_left;
  logic [HINT_SPAN_W-1:0] burst_beats;
  logic burst_row_end;
  logic ar_free;
  logic burst_load;

  assign page_left = (PageBeatsW + 1)'(PageBeats) - (PageBeatsW + 1)'(burst_addr_q[11:BeatShift]);
  assign burst_beats = ((PageBeatsW + 1)'(beats_left_q) > page_left) ? HINT_SPAN_W'(page_left)
      : beats_left_q;
  assign burst_row_end = burst_beats == beats_left_q;
  assign ar_free = !ar_valid_o || ar_ready_i;
  assign burst_load = (state_q == FETCH_BURST) && ar_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= FETCH_IDLE;
    end else begin
      unique case (state_q)
        FETCH_IDLE: if (tile_valid_i) state_q <= FETCH_GEOM;
        FETCH_GEOM: state_q <= FETCH_PLAN;
        FETCH_PLAN: state_q <= FETCH_WAIT;
        FETCH_WAIT: if (alloc) state_q <= FETCH_ADDR;
        FETCH_ADDR: state_q <= FETCH_BURST;
        FETCH_BURST:
        if (burst_load && burst_row_end && (rows_left_q == HINT_SPAN_W'(1))) state_q <= FETCH_IDLE;
        default: state_q <= FETCH_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (tile_valid_i && tile_ready_o) begin
      tile_q <= tile_i;
    end
    if (state_q == FETCH_GEOM) begin
      col_first_q <= tile_q.tx == '0;
      row_first_q <= tile_q.ty == '0;
      col_start_q <= col_start;
      row_start_q <= row_start;
      cols_q      <= HINT_SPAN_W'(col_last - EdgeW'(col_start) + 1'b1);
      rows_q      <= HINT_SPAN_W'(row_last - EdgeW'(row_start) + 1'b1);
    end
    if (state_q == FETCH_PLAN) begin
      beats_q     <= HINT_BEATS_W'(cols_q) * HINT_BEATS_W'(rows_q);
      row_index_q <= width_q * row_start_q;
    end
    if (state_q == FETCH_ADDR) begin
      row_addr_q <= base_q + (AXI_ADDR_W'(row_index_q + (2 * TILES_W)'(col_start_q)) << BeatShift);
      burst_addr_q <= base_q + (AXI_ADDR_W'(row_index_q + (2 * TILES_W)'(col_start_q)) << BeatShift);
      beats_left_q <= cols_q;
      rows_left_q <= rows_q;
    end
    if (burst_load) begin
      if (burst_row_end) begin
        row_addr_q   <= row_addr_q + stride_q;
        burst_addr_q <= row_addr_q + stride_q;
        beats_left_q <= cols_q;
        rows_left_q  <= rows_left_q - 1'b1;
      end else begin
        burst_addr_q <= burst_addr_q + (AXI_ADDR_W'(burst_beats) << BeatShift);
        beats_left_q <= beats_left_q - burst_beats;
      end
    end
  end

  // read request register, held until the AXI unit takes it
  logic ar_valid_q;
  axi_addr_t ar_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else if (ar_free) begin
      ar_valid_q <= burst_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (burst_load) begin
      ar_q.addr <= burst_addr_q;
      ar_q.len  <= AXI_LEN_W'(burst_beats - 1'b1);
    end
  end

  assign ar_valid_o = ar_valid_q;
  assign ar_o = ar_q;

  // beats return in issue order, so they fill the buffer in record order
  logic beat;
  logic beat_error;
  logic [HINT_BUF_W-1:0] write_ptr_q;
  logic [HINT_BEATS_W-1:0] recv_count_q;
  logic recv_done;
  logic burst_error_q;
  logic read_error_q;
  logic job_pop;

  assign r_ready_o = 1'b1;
  assign beat = r_valid_i;
  assign beat_error = r_i.resp != AXI_RESP_OKAY;
  assign recv_done = beat && (recv_count_q + 1'b1 == rec_beats_q[RecW'(recv_ptr_q)]);
  assign job_pop = job_valid_o && job_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_ptr_q   <= '0;
      recv_ptr_q    <= '0;
      pop_ptr_q     <= '0;
      beat_alloc_q  <= '0;
      beat_free_q   <= '0;
      write_ptr_q   <= '0;
      recv_count_q  <= '0;
      burst_error_q <= 1'b0;
      read_error_q  <= 1'b0;
    end else begin
      if (alloc) begin
        alloc_ptr_q  <= alloc_ptr_q + 1'b1;
        beat_alloc_q <= beat_alloc_q + BufPtrW'(beats_q);
      end
      if (read_i) begin
        beat_free_q <= beat_free_q + 1'b1;
      end
      if (beat) begin
        write_ptr_q  <= write_ptr_q + 1'b1;
        recv_count_q <= recv_done ? '0 : recv_count_q + 1'b1;
      end
      if (recv_done) begin
        recv_ptr_q <= recv_ptr_q + 1'b1;
      end
      if (job_pop) begin
        pop_ptr_q <= pop_ptr_q + 1'b1;
      end
      read_error_q <= beat && r_i.last && (burst_error_q || beat_error);
      if (beat) begin
        burst_error_q <= !r_i.last && (burst_error_q || beat_error);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc) begin
      rec_q[RecW'(alloc_ptr_q)] <= '{
          tile: tile_q,
          base: HINT_BUF_W'(beat_alloc_q),
          col_first: col_first_q,
          cols: cols_q,
          row_first: row_first_q,
          rows: rows_q,
          error: 1'b0
      };
      rec_beats_q[RecW'(alloc_ptr_q)] <= beats_q;
    end
    for (int n = 0; n < HINT_TILES_AHEAD; n++) begin
      if (alloc && (RecW'(alloc_ptr_q) == RecW'(n))) begin
        rec_error_q[n] <= 1'b0;
      end else if (beat && beat_error && (RecW'(recv_ptr_q) == RecW'(n))) begin
        rec_error_q[n] <= 1'b1;
      end
    end
  end

  ftb_ram_1r1w #(
      .Depth(HINT_BUF_BEATS),
      .Width(AXI_DATA_W)
  ) u_beats (
      .clk_i  (clk_i),
      .re_i   (read_i),
      .raddr_i(read_addr_i),
      .rdata_o(read_data_o),
      .we_i   (beat),
      .waddr_i(write_ptr_q),
      .wdata_i(r_i.data)
  );

  // a record leaves once all its beats are in
  always_comb begin
    job_o = rec_q[RecW'(pop_ptr_q)];
    job_o.error = rec_error_q[RecW'(pop_ptr_q)];
  end

  assign job_valid_o  = pop_ptr_q != recv_ptr_q;
  assign read_error_o = read_error_q;
  assign idle_o       = (state_q == FETCH_IDLE) && (alloc_ptr_q == pop_ptr_q);

`ifndef FTB_NO_ASSERT
  // bursts outstanding and the surface the frame reads
  logic [BurstCntW-1:0] bursts_q;
  logic [AXI_ADDR_W:0] surface_end;
  logic [AXI_ADDR_W:0] burst_end;
  logic [12:0] page_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bursts_q <= '0;
    end else begin
      bursts_q <= bursts_q + BurstCntW'(ar_valid_o && ar_ready_i) - BurstCntW'(beat && r_i.last);
    end
  end

  assign surface_end = (AXI_ADDR_W + 1)'(cfg_i.prev_hint_base)
      + ((AXI_ADDR_W + 1)'(cfg_i.width_tiles * cfg_i.height_tiles) << BeatShift);
  assign burst_end = (AXI_ADDR_W + 1)'(ar_o.addr) + (((AXI_ADDR_W + 1)'(ar_o.len) + 1'b1) << BeatShift);
  assign page_end = 13'(ar_o.addr[11:0]) + ((13'(ar_o.len) + 1'b1) << BeatShift);

  // reference bursts of the work tile taken last, from its ring and the 4 KiB page alone
  hint_tile_t taken_q;
  logic taken_open_q;
  logic loaded_q;
  int ref_row_q;
  int ref_col_q;
  int requested_q;
  int ref_cols;
  int ref_rows;
  int ref_beats;
  int ref_len;
  int requested;
  longint ref_addr;

  always_comb begin
    int index;
    int page_beats;
    ref_cols = hint_ring_span(taken_q.tx, taken_q.rate, cfg_i.width_tiles);
    ref_rows = hint_ring_span(taken_q.ty, taken_q.rate, cfg_i.height_tiles);
    ref_beats = ref_cols * ref_rows;
    index = int'(cfg_i.width_tiles) * (hint_ring_first(taken_q.ty) + ref_row_q) +
        hint_ring_first(taken_q.tx) + ref_col_q;
    ref_addr = longint'(cfg_i.prev_hint_base) + longint'(index) * longint'(HINT_TILE_BYTES);
    page_beats = (4096 - int'(ref_addr[11:0])) / int'(HINT_TILE_BYTES);
    ref_len = (ref_cols - ref_col_q < page_beats) ? ref_cols - ref_col_q : page_beats;
    requested = requested_q + (loaded_q ? int'(ar_o.len) + 1 : 0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_open_q <= 1'b0;
      loaded_q     <= 1'b0;
      ref_row_q    <= 0;
      ref_col_q    <= 0;
      requested_q  <= 0;
    end else begin
      loaded_q <= burst_load;
      if (tile_valid_i && tile_ready_o) begin
        taken_open_q <= 1'b1;
        ref_row_q    <= 0;
        ref_col_q    <= 0;
        requested_q  <= 0;
      end else begin
        if (state_q == FETCH_IDLE) begin
          taken_open_q <= 1'b0;
        end
        if (loaded_q) begin
          requested_q <= requested;
          if (ref_col_q + ref_len >= ref_cols) begin
            ref_row_q <= ref_row_q + 1;
            ref_col_q <= 0;
          end else begin
            ref_col_q <= ref_col_q + ref_len;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (tile_valid_i && tile_ready_o) begin
      taken_q <= tile_i;
    end
  end

  `FTB_ASSERT(beats_of_ring, alloc |-> int'(beats_q) == ref_beats)
  `FTB_ASSERT(burst_row_of_ring, loaded_q |-> ref_row_q < ref_rows)
  `FTB_ASSERT(burst_addr_of_ring, loaded_q |-> longint'(ar_o.addr) == ref_addr)
  `FTB_ASSERT(burst_len_of_ring, loaded_q |-> int'(ar_o.len) + 1 == ref_len)
  `FTB_ASSERT(beats_requested, taken_open_q && (state_q == FETCH_IDLE) |-> requested == ref_beats)

  `FTB_ASSERT(records_bound, (alloc_ptr_q - pop_ptr_q) <= RecPtrW'(HINT_TILES_AHEAD))
  `FTB_ASSERT(records_in_order, (recv_ptr_q - pop_ptr_q) <= (alloc_ptr_q - pop_ptr_q))
  `FTB_ASSERT(buffer_bound, beats_used <= BufPtrW'(HINT_BUF_BEATS))
  `FTB_ASSERT(buffer_free_used, read_i |-> beats_used != '0)
  `FTB_ASSERT(beat_expected, beat |-> recv_ptr_q != alloc_ptr_q)
  `FTB_ASSERT(burst_in_page, ar_valid_o |-> page_end <= 13'h1000)
  `FTB_ASSERT(
      burst_in_surface,
      ar_valid_o |-> (AXI_ADDR_W + 1)'(ar_o.addr) >= (AXI_ADDR_W + 1)'(cfg_i.prev_hint_base) && burst_end <= surface_end)
  `FTB_ASSERT(burst_in_row, ar_valid_o |-> 32'(ar_o.len) < HINT_WINDOW_TILES)
  `FTB_ASSERT(bursts_bound, 32'(bursts_q) <= AXI_MAX_READS)
  `FTB_ASSERT(
      span_legal,
      state_q == FETCH_PLAN |-> cols_q != '0 && 32'(cols_q) <= HINT_WINDOW_TILES && rows_q != '0 && 32'(rows_q) <= HINT_WINDOW_TILES)
  `FTB_ASSERT_HS(ar_stable, ar_valid_o, ar_ready_i, ar_o)
  `FTB_ASSERT_KNOWN(ar_valid_known, ar_valid_o)
  `FTB_ASSERT_KNOWN(job_valid_known, job_valid_o)
  `FTB_COVER(page_split, burst_load && !burst_row_end)
  `FTB_COVER(records_full, rec_full)
  `FTB_COVER(buffer_wait, state_q == FETCH_WAIT && !rec_full && !alloc)
`endif

endmodule
