`include "ftb_assert.svh"

module ftb_hint_reader_filter
  import ftb_pkg::*;
  import ftb_hint_pkg::*;
#(
    parameter int unsigned VrowDepth = 8
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_cfg_t                  cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        job_valid_i,
    output logic                        job_ready_o,
    input  hint_job_t                   job_i,
    output logic                        read_o,
    output logic       [HINT_BUF_W-1:0] read_addr_o,
    input  logic       [AXI_DATA_W-1:0] read_data_i,
    output logic                        vrow_valid_o,
    input  logic                        vrow_ready_i,
    output hint_vrow_t                  vrow_o,
    output logic                        idle_o
);

  localparam int unsigned Taps = 2 * DILATE_MAX + 1;
  localparam int unsigned Pairs = DILATE_MAX + 1;
  localparam int unsigned CreditW = $clog2(VrowDepth + 1);
  localparam int unsigned BlockRowW = $clog2(HINT_TILE_BLOCKS);
  localparam int unsigned CoordW = TILES_W + BlockRowW;
  localparam int unsigned StripeW = PHASE_W;
  localparam logic [HINT_ROW_W-1:0] FirstHomeRow = HINT_ROW_W'(2 * DILATE_MAX);

  typedef hint_block_t [HINT_HOME_BLOCKS-1:0] home_row_t;
  typedef hint_block_t [HINT_HOME_BLOCKS-1:0][Pairs-1:0] pair_row_t;

  function automatic hint_block_t block_min(hint_block_t a, hint_block_t b);
    block_min.value  = (a.value < b.value) ? a.value : b.value;
    block_min.coarse = a.coarse || b.coarse;
  endfunction

  // window of up to four blocks either side, taps beyond the dilation left out
  function automatic pair_row_t pair_mins(hint_block_t [HINT_HOME_BLOCKS-1:0][Taps-1:0] taps,
                                          logic [DILATE_W-1:0] dilate);
    hint_block_t [Taps-1:0] kept;
    for (int x = 0; x < HINT_HOME_BLOCKS; x++) begin
      for (int i = 0; i < Taps; i++) begin
        kept[i] = ((i >= DILATE_MAX - int'(dilate)) && (i <= DILATE_MAX + int'(dilate)))
            ? taps[x][i] : HINT_BLOCK_NONE;
      end
      for (int p = 0; p < DILATE_MAX / 2; p++) begin
        pair_mins[x][p] = block_min(kept[2*p], kept[2*p+1]);
        pair_mins[x][Pairs-1-p] = block_min(kept[Taps-2-2*p], kept[Taps-1-2*p]);
      end
      pair_mins[x][DILATE_MAX/2] = kept[DILATE_MAX];
    end
  endfunction

  function automatic home_row_t row_mins(pair_row_t pairs);
    for (int x = 0; x < HINT_HOME_BLOCKS; x++) begin
      row_mins[x] = block_min(
          block_min(
              block_min(pairs[x][0], pairs[x][1]), block_min(pairs[x][2], pairs[x][3])
          ),
          pairs[x][4]
      );
    end
  endfunction

  logic [DILATE_W-1:0] dilate_q;

  always_ff @(posedge clk_i) begin
    dilate_q <= (cfg_i.dilate > DILATE_W'(DILATE_MAX)) ? DILATE_W'(DILATE_MAX) : cfg_i.dilate;
  end

  // loader: the window rows of a work tile into two halves, a tile row of beats each
  logic                                                                         job_active_q;
  /* verilator lint_off UNUSEDSIGNAL */
  hint_job_t                                                                    job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [HINT_WROW_W-1:0]                                                wrow_q;
  logic        [HINT_SPAN_W-1:0]                                                col_q;
  logic        [ HINT_BUF_W-1:0]                                                read_ptr_q;
  logic                                                                         reading_q;
  logic                                                                         fill_sel_q;
  logic        [            1:0]                                                half_busy_q;
  logic        [            1:0]                                                half_full_q;
  logic        [            1:0][HINT_WINDOW_TILES-1:0]                         half_mask_q;
  hint_row_t   [            1:0]                                                half_meta_q;
  hint_block_t [            1:0][ HINT_TILE_BLOCKS-1:0][HINT_WINDOW_BLOCKS-1:0] half_q;
  logic                                                                         job_take;
  logic                                                                         row_start;
  logic                                                                         row_valid;
  logic                                                                         last_col;
  logic                                                                         row_done;
  logic        [HINT_WROW_W-1:0]                                                wrow_last;
  logic        [  HINT_SPAN_W:0]                                                row_after;

  assign job_ready_o = !job_active_q;
  assign job_take = job_valid_i && job_ready_o;
  assign row_start = job_active_q && !reading_q && !half_busy_q[fill_sel_q];
  assign row_after = (HINT_SPAN_W + 1)'(job_q.row_first) + (HINT_SPAN_W + 1)'(job_q.rows);
  assign row_valid = ((HINT_SPAN_W + 1)'(wrow_q) >= (HINT_SPAN_W + 1)'(job_q.row_first))
      && ((HINT_SPAN_W + 1)'(wrow_q) < row_after);
  assign last_col = col_q == job_q.cols - 1'b1;
  assign row_done = (row_start && !row_valid) || (reading_q && last_col);
  assign wrow_last = (HINT_WROW_W'(1) << job_q.tile.rate) + 1'b1;

  assign read_o = reading_q;
  assign read_addr_o = read_ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_active_q <= 1'b0;
      reading_q    <= 1'b0;
      fill_sel_q   <= 1'b0;
    end else begin
      if (job_take) begin
        job_active_q <= 1'b1;
      end else if (row_done && (wrow_q == wrow_last)) begin
        job_active_q <= 1'b0;
      end
      if (row_start && row_valid) begin
        reading_q <= 1'b1;
      end else if (reading_q && last_col) begin
        reading_q <= 1'b0;
      end
      if (row_done) begin
        fill_sel_q <= !fill_sel_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_take) begin
      job_q      <= job_i;
      wrow_q     <= '0;
      read_ptr_q <= job_i.base;
    end else begin
      if (row_done) begin
        wrow_q <= wrow_q + 1'b1;
      end
      if (reading_q) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
    end
    if (row_start) begin
      col_q <= '0;
    end else if (reading_q) begin
      col_q <= col_q + 1'b1;
    end
  end

  // read data lands a cycle after its read
  logic                   land_q;
  logic                   land_sel_q;
  logic                   land_last_q;
  logic [HINT_WROW_W-1:0] land_col_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      land_q <= 1'b0;
    end else begin
      land_q <= reading_q;
    end
  end

  always_ff @(posedge clk_i) begin
    land_sel_q  <= fill_sel_q;
    land_last_q <= last_col;
    land_col_q  <= HINT_WROW_W'(col_q) + HINT_WROW_W'(job_q.col_first);
  end

  // emitter: four block rows of a full half, rows from the first home row on against credits
  logic [BlockRowW-1:0] emit_q;
  logic emit_sel_q;
  logic [HINT_ROW_W-1:0] emit_row;
  logic emit_home;
  logic emit;
  logic [CreditW-1:0] credits_q;
  logic vrow_pop;

  assign emit_row = {half_meta_q[emit_sel_q].row[HINT_WROW_W-1:0], emit_q};
  assign emit_home = emit_row >= FirstHomeRow;
  assign emit = half_full_q[emit_sel_q] && (!emit_home || (credits_q != '0));
  assign vrow_pop = vrow_valid_o && vrow_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emit_q      <= '0;
      emit_sel_q  <= 1'b0;
      half_busy_q <= '0;
      half_full_q <= '0;
      credits_q   <= CreditW'(VrowDepth);
    end else begin
      for (int h = 0; h < 2; h++) begin
        if (row_start && (fill_sel_q == 1'(h))) begin
          half_busy_q[h] <= 1'b1;
          half_full_q[h] <= !row_valid;
        end else if (land_q && land_last_q && (land_sel_q == 1'(h))) begin
          half_full_q[h] <= 1'b1;
        end else if (emit && (emit_sel_q == 1'(h)) && (emit_q == '1)) begin
          half_busy_q[h] <= 1'b0;
          half_full_q[h] <= 1'b0;
        end
      end
      if (emit) begin
        emit_q <= emit_q + 1'b1;
        if (emit_q == '1) begin
          emit_sel_q <= !emit_sel_q;
        end
      end
      credits_q <= credits_q - CreditW'(emit && emit_home) + CreditW'(vrow_pop);
    end
  end

  // halves hold the window row index in the row field until they are emitted
  always_ff @(posedge clk_i) begin
    for (int h = 0; h < 2; h++) begin
      if (row_start && (fill_sel_q == 1'(h))) begin
        half_mask_q[h] <= '0;
        half_meta_q[h] <= '{tile: job_q.tile, error: job_q.error, row: HINT_ROW_W'(wrow_q)};
      end else if (land_q && (land_sel_q == 1'(h))) begin
        half_mask_q[h][land_col_q] <= 1'b1;
      end
    end
    if (land_q) begin
      for (int by = 0; by < HINT_TILE_BLOCKS; by++) begin
        for (int bx = 0; bx < HINT_TILE_BLOCKS; bx++) begin
          logic [15:0] word;
          word = read_data_i[16*(HINT_TILE_BLOCKS*by+bx)+:16];
          half_q[land_sel_q][by][HINT_TILE_BLOCKS*land_col_q+bx] <= '{
              value: word[15:2],
              coarse: word[1:0] > half_meta_q[land_sel_q].tile.rate
          };
        end
      end
    end
  end

  // emitted block row, the blocks of tiles not read left out
  logic                                 e_valid_q;
  hint_row_t                            e_meta_q;
  hint_block_t [HINT_WINDOW_BLOCKS-1:0] e_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e_valid_q <= 1'b0;
    end else begin
      e_valid_q <= emit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit) begin
      e_meta_q     <= half_meta_q[emit_sel_q];
      e_meta_q.row <= emit_row;
      for (int b = 0; b < HINT_WINDOW_BLOCKS; b++) begin
        e_row_q[b] <= half_mask_q[emit_sel_q][b/HINT_TILE_BLOCKS]
            ? half_q[emit_sel_q][emit_q][b] : HINT_BLOCK_NONE;
      end
    end
  end

  // horizontal pass
  logic h1_valid_q;
  logic h2_valid_q;
  hint_row_t h1_meta_q;
  hint_row_t h2_meta_q;
  pair_row_t h1_q;
  home_row_t h2_q;
  hint_block_t [HINT_HOME_BLOCKS-1:0][Taps-1:0] h_taps;

  always_comb begin
    for (int x = 0; x < HINT_HOME_BLOCKS; x++) begin
      for (int i = 0; i < Taps; i++) begin
        h_taps[x][i] = e_row_q[x+i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      h1_valid_q <= 1'b0;
      h2_valid_q <= 1'b0;
    end else begin
      h1_valid_q <= e_valid_q;
      h2_valid_q <= h1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    h1_meta_q <= e_meta_q;
    h1_q      <= pair_mins(h_taps, dilate_q);
    h2_meta_q <= h1_meta_q;
    h2_q      <= row_mins(h1_q);
  end

  // vertical pass over the last eight rows and the current one
  home_row_t [2*DILATE_MAX-1:0] past_q;
  hint_block_t [HINT_HOME_BLOCKS-1:0][Taps-1:0] v_taps;
  logic v1_valid_q;
  logic v2_valid_q;
  hint_row_t v1_meta_q;
  hint_row_t v2_meta_q;
  pair_row_t v1_q;
  home_row_t v2_q;

  always_ff @(posedge clk_i) begin
    if (h2_valid_q) begin
      past_q[0] <= h2_q;
      for (int j = 1; j < 2 * DILATE_MAX; j++) begin
        past_q[j] <= past_q[j-1];
      end
    end
  end

  always_comb begin
    for (int x = 0; x < HINT_HOME_BLOCKS; x++) begin
      for (int j = 0; j < Taps - 1; j++) begin
        v_taps[x][j] = past_q[Taps-2-j][x];
      end
      v_taps[x][Taps-1] = h2_q[x];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v1_valid_q <= 1'b0;
      v2_valid_q <= 1'b0;
    end else begin
      v1_valid_q <= h2_valid_q && (h2_meta_q.row >= FirstHomeRow);
      v2_valid_q <= v1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    v1_meta_q <= h2_meta_q;
    v1_q      <= pair_mins(v_taps, dilate_q);
    v2_meta_q <= v1_meta_q;
    v2_q      <= row_mins(v1_q);
  end

  // hints of the home row: zero on a coarser code, a read error, the refresh stripe or outside
  hint_vrow_t vrow_in;
  logic [HINT_HOME_W-1:0] home_y;
  logic [StripeW-1:0] stripe_mask;
  logic [StripeW-1:0] stripe_phase;
  logic fifo_ready;
  logic [$clog2(VrowDepth+1)-1:0] fifo_count;

  assign home_y = HINT_HOME_W'(v2_meta_q.row - FirstHomeRow);
  assign stripe_mask = StripeW'((8'd1 << cfg_i.refresh) - 1'b1);
  assign stripe_phase = cfg_i.phase & stripe_mask;

  always_comb begin
    logic [CoordW-1:0] block_x;
    logic [CoordW-1:0] block_y;
    logic [StripeW-1:0] block_sum;
    logic stripe;
    logic outside;
    block_y = {v2_meta_q.tile.ty, BlockRowW'(0)} + CoordW'(home_y);
    for (int x = 0; x < HINT_HOME_BLOCKS; x++) begin
      block_x = {v2_meta_q.tile.tx, BlockRowW'(0)} + CoordW'(x);
      block_sum = StripeW'(block_x) + StripeW'(block_y);
      stripe = (cfg_i.refresh != '0) && ((block_sum & stripe_mask) == stripe_phase);
      outside = (block_x >= {cfg_i.width_tiles, BlockRowW'(0)})
          || (block_y >= {cfg_i.height_tiles, BlockRowW'(0)});
      vrow_in.hint[x] = (v2_q[x].coarse || v2_meta_q.error || stripe || outside) ? '0
          : v2_q[x].value;
    end
    vrow_in.rate = v2_meta_q.tile.rate;
    vrow_in.last = home_y == HINT_HOME_W'((HINT_TILE_BLOCKS << v2_meta_q.tile.rate) - 1);
  end

  ftb_fifo #(
      .Width($bits(hint_vrow_t)),
      .Depth(VrowDepth)
  ) u_vrows (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (v2_valid_q),
      .in_ready_o (fifo_ready),
      .in_i       (vrow_in),
      .out_valid_o(vrow_valid_o),
      .out_ready_i(vrow_ready_i),
      .out_o      (vrow_o),
      .count_o    (fifo_count)
  );

  assign idle_o = !job_active_q && (half_busy_q == '0) && !land_q && !e_valid_q && !h1_valid_q
      && !h2_valid_q && !v1_valid_q && !v2_valid_q && !vrow_valid_o;

`ifndef FTB_NO_ASSERT
  // block rows leave in order, from row 0 to the last of the work tile's window
  logic [HINT_ROW_W-1:0] next_row_q;
  logic [HINT_ROW_W-1:0] last_row;

  assign last_row = HINT_ROW_W'((HINT_TILE_BLOCKS << e_meta_q.tile.rate) + 2 * HINT_TILE_BLOCKS - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_row_q <= '0;
    end else if (e_valid_q) begin
      next_row_q <= (e_meta_q.row == last_row) ? '0 : e_meta_q.row + 1'b1;
    end
  end

  // reads of each job against the ring of its work tile, from the buffer in record order
  logic [HINT_BUF_W-1:0] next_base_q;
  int reads_q;
  int job_cols;
  int job_rows;
  logic job_end;

  assign job_cols = hint_ring_span(job_i.tile.tx, job_i.tile.rate, cfg_i.width_tiles);
  assign job_rows = hint_ring_span(job_i.tile.ty, job_i.tile.rate, cfg_i.height_tiles);
  assign job_end  = job_active_q && row_done && (wrow_q == wrow_last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_base_q <= '0;
      reads_q     <= 0;
    end else begin
      if (job_take) begin
        next_base_q <= job_i.base + HINT_BUF_W'(job_cols * job_rows);
        reads_q     <= 0;
      end else if (read_o) begin
        reads_q <= reads_q + 1;
      end
    end
  end

  `FTB_ASSERT(
      job_of_ring,
      job_take |-> (int'(job_i.cols) == job_cols) && (int'(job_i.rows) == job_rows) && (job_i.col_first == (job_i.tile.tx == '0)) && (job_i.row_first == (job_i.tile.ty == '0)))
  `FTB_ASSERT(job_base_in_order, job_take |-> job_i.base == next_base_q)
  `FTB_ASSERT(read_addr_in_order, read_o |-> read_addr_o == job_q.base + HINT_BUF_W'(reads_q))
  `FTB_ASSERT(reads_of_ring, job_end |-> reads_q + int'(read_o) == hint_ring_span(
                             job_q.tile.tx, job_q.tile.rate, cfg_i.width_tiles) * hint_ring_span(
                             job_q.tile.ty, job_q.tile.rate, cfg_i.height_tiles))
  `FTB_ASSERT(rows_in_order, e_valid_q |-> e_meta_q.row == next_row_q)
  `FTB_ASSERT(vrow_has_room, v2_valid_q |-> fifo_ready)
  `FTB_ASSERT(credits_bound, 32'(credits_q) <= VrowDepth)
  `FTB_ASSERT(credits_cover_fifo, 32'(fifo_count) + 32'(credits_q) <= VrowDepth)
  `FTB_ASSERT(
      read_in_row,
      read_o |-> 32'(HINT_WROW_W'(col_q) + HINT_WROW_W'(job_q.col_first)) < HINT_WINDOW_TILES)
  `FTB_ASSERT_KNOWN(vrow_valid_known, vrow_valid_o)
  `FTB_COVER(credits_exhausted, half_full_q[emit_sel_q] && emit_home && (credits_q == '0))
  `FTB_COVER(both_halves_full, half_full_q == 2'b11)
  `FTB_COVER(coarse_block, v2_valid_q && v2_q[0].coarse)
`endif

endmodule
