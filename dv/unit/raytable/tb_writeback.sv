module tb_writeback;

  import ftb_pkg::*;

  localparam int unsigned MaxWidth = 17;
  localparam int unsigned MaxHeight = 13;
  localparam int unsigned MaxTiles = MaxWidth * MaxHeight;
  localparam int unsigned Region = 4;
  localparam longint CycleLimit = 2_000_000;

  logic clk;
  logic rst_n;
  frame_cfg_t cfg;
  logic frame_start;
  logic tile_open_valid;
  tile_open_t tile_open;
  logic [NUM_LANES-1:0] const_valid;
  logic [NUM_LANES-1:0] const_ready;
  pixel_t [NUM_LANES-1:0] const_px;
  logic fin_valid;
  logic fin_ready;
  pixel_t fin_px;
  logic ctx_free_valid;
  logic [CTX_W-1:0] ctx_free;
  logic tile_done;
  logic write_error;
  logic hint_write_error;
  logic aw_valid;
  logic aw_ready;
  axi_addr_t aw;
  logic w_valid;
  logic w_ready;
  axi_wdata_t w;
  logic b_valid;
  logic b_ready;
  logic [1:0] b_resp;

  ftb_writeback dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cfg_i            (cfg),
      .frame_start_i    (frame_start),
      .tile_open_valid_i(tile_open_valid),
      .tile_open_i      (tile_open),
      .const_px_valid_i (const_valid),
      .const_px_ready_o (const_ready),
      .const_px_i       (const_px),
      .fin_px_valid_i   (fin_valid),
      .fin_px_ready_o   (fin_ready),
      .fin_px_i         (fin_px),
      .ctx_free_valid_o (ctx_free_valid),
      .ctx_free_o       (ctx_free),
      .tile_done_o      (tile_done),
      .write_error_o    (write_error),
      .hint_write_error_o(hint_write_error),
      .aw_valid_o       (aw_valid),
      .aw_ready_i       (aw_ready),
      .aw_o             (aw),
      .w_valid_o        (w_valid),
      .w_ready_i        (w_ready),
      .w_o              (w),
      .b_valid_i        (b_valid),
      .b_ready_o        (b_ready),
      .b_resp_i         (b_resp)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int errors = 0;
  longint cyc = 0;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cyc, what);
  endtask

  // frame: size and rate of each region (log2), 3 for a random rate per region
  int width;
  int height;
  int tiles;
  int rate_mode;

  // work tiles in walk order, with the value of each block as sent
  int wt_count;
  int wt_x[$];
  int wt_y[$];
  int wt_rate[$];
  logic [63:0] blk_rgba[$][TILE_PIXELS];
  logic [15:0] blk_depth[$][TILE_PIXELS];
  logic [HINT_W-1:0] blk_hint[$][TILE_PIXELS];
  bit blk_outside[$][TILE_PIXELS];

  // output tiles: the work tile holding each, its place in it, and what was written
  int tile_wt[MaxTiles];
  bit tile_started[MaxTiles];
  bit tile_sent[MaxTiles];
  int wt_tiles_left[$];

  // contexts and their pixels still to send
  bit ctx_busy[NUM_CTX];
  int ctx_wt[NUM_CTX];
  int ctx_todo[NUM_CTX][$];
  int next_wt;
  int wts_freed;
  int tiles_done;
  int errors_sent;
  int errors_seen;
  int outside_sent;
  int multi_error_tile;
  bit multi_error_sent;
  int hint_bursts;
  int hint_errors_sent;
  int hint_errors_seen;
  bit hint_error_now;

  // the next write address expected of the drain: 0 any color burst, 1 the depth burst and 2
  // the hint burst of aw_next_tile
  int aw_next_kind;
  int aw_next_tile;

  // events due from the responses driven in the previous cycle
  bit due_done;
  bit due_error;
  bit due_hint_error;

  // output tiles of the work tile being drained, in the order expected
  int drain_order[$];

  // address and data channels
  typedef struct {
    int tile;
    bit depth;
    bit hint;
    int beats;
  } burst_t;
  burst_t aw_queue[$];
  int w_beat;
  longint b_due[$];
  bit b_error[$];
  bit b_hint[$];
  bit b_tile_last[$];

  bit const_hold[NUM_LANES];
  bit fin_hold;

  // reset release and the accesses forced into its first cycle
  bit release_pending;
  bit open_now;
  bit error_now;

  // the work tiles of the frame, regions in raster order and work tiles in raster order
  // within each, those whose top-left output tile lies outside the image skipped
  task automatic build_frame(int w_tiles, int h_tiles, int mode);
    width = w_tiles;
    height = h_tiles;
    tiles = w_tiles * h_tiles;
    rate_mode = mode;
    wt_x.delete();
    wt_y.delete();
    wt_rate.delete();
    blk_rgba.delete();
    blk_depth.delete();
    blk_hint.delete();
    blk_outside.delete();
    wt_tiles_left.delete();
    wt_count = 0;
    for (int ry = 0; ry < (height + Region - 1) / Region; ry++) begin
      for (int rx = 0; rx < (width + Region - 1) / Region; rx++) begin
        int s = (mode == 3) ? $urandom_range(2) : mode;
        int r = 1 << s;
        for (int j = 0; j < Region / r; j++) begin
          for (int i = 0; i < Region / r; i++) begin
            int tx = Region * rx + r * i;
            int ty = Region * ry + r * j;
            int left = 0;
            logic [63:0] rgba[TILE_PIXELS];
            logic [15:0] depth[TILE_PIXELS];
            logic [HINT_W-1:0] hint[TILE_PIXELS];
            bit outside[TILE_PIXELS];
            int hint_base = $urandom % (1 << HINT_W);
            if (tx >= width || ty >= height) continue;
            for (int p = 0; p < TILE_PIXELS; p++) begin
              int x0 = TILE_DIM * tx + r * (p % TILE_DIM);
              int y0 = TILE_DIM * ty + r * (p / TILE_DIM);
              rgba[p] = {$urandom, $urandom};
              depth[p] = 16'($urandom);
              case ($urandom % 40)
                0: hint[p] = '0;
                1: hint[p] = '1;
                2, 3, 4, 5: hint[p] = HINT_W'($urandom);
                default: hint[p] = HINT_W'(hint_base + $urandom % 512);
              endcase
              outside[p] = x0 >= TILE_DIM * width || y0 >= TILE_DIM * height;
            end
            for (int oj = 0; oj < r; oj++) begin
              for (int oi = 0; oi < r; oi++) begin
                if (tx + oi < width && ty + oj < height) begin
                  tile_wt[(ty+oj)*width+tx+oi] = wt_count;
                  left++;
                end
              end
            end
            wt_x.push_back(tx);
            wt_y.push_back(ty);
            wt_rate.push_back(s);
            blk_rgba.push_back(rgba);
            blk_depth.push_back(depth);
            blk_hint.push_back(hint);
            blk_outside.push_back(outside);
            wt_tiles_left.push_back(left);
            wt_count++;
          end
        end
      end
    end
    for (int t = 0; t < tiles; t++) begin
      tile_started[t] = 0;
      tile_sent[t] = 0;
    end
    // an error response in the middle of the drain of a work tile of several output tiles
    multi_error_tile = -1;
    for (int k = 0; k < wt_count && multi_error_tile < 0; k++) begin
      if (wt_tiles_left[k] >= 3) multi_error_tile = wt_y[k] * width + wt_x[k] + 1;
    end
    multi_error_sent = 0;
  endtask

  // pixel (x, y) of output tile n: block ((16 i + x) >> s, (16 j + y) >> s) of its work tile
  function automatic int block_of(int n, int pixel);
    int k = tile_wt[n];
    int i = n % width - wt_x[k];
    int j = n / width - wt_y[k];
    int bx = (TILE_DIM * i + pixel % TILE_DIM) >> wt_rate[k];
    int by = (TILE_DIM * j + pixel / TILE_DIM) >> wt_rate[k];
    return TILE_DIM * by + bx;
  endfunction

  function automatic logic [63:0] expect_rgba(int n, int pixel);
    return blk_rgba[tile_wt[n]][block_of(n, pixel)];
  endfunction

  function automatic logic [15:0] expect_depth(int n, int pixel);
    return blk_depth[tile_wt[n]][block_of(n, pixel)];
  endfunction

  // hint beat of output tile n from the specification: halfword 4 by + bx holds the minimum
  // of the block's 16 pixel hints shifted left by two, with the rate code below
  function automatic logic [255:0] expect_hint_beat(int n);
    logic [255:0] beat = '0;
    for (int by = 0; by < 4; by++) begin
      for (int bx = 0; bx < 4; bx++) begin
        int least = 1 << HINT_W;
        for (int j = 0; j < 4; j++) begin
          for (int i = 0; i < 4; i++) begin
            int pixel = TILE_DIM * (4 * by + j) + 4 * bx + i;
            int h = int'(blk_hint[tile_wt[n]][block_of(n, pixel)]);
            if (h < least) least = h;
          end
        end
        beat[16*(4*by+bx)+:16] = 16'((least << 2) | wt_rate[tile_wt[n]]);
      end
    end
    return beat;
  endfunction

  function automatic pixel_t make_pixel(int c, int pix);
    pixel_t p;
    p.ctx = CTX_W'(c);
    p.pix = PIX_W'(pix);
    p.outside = blk_outside[ctx_wt[c]][pix];
    p.rgba = blk_rgba[ctx_wt[c]][pix];
    p.depth = blk_depth[ctx_wt[c]][pix];
    p.hint = blk_hint[ctx_wt[c]][pix];
    return p;
  endfunction

  // take a random pending pixel of lane k from any context; outside pixels come from the
  // constant path only
  function automatic bit pick_pixel(int lane, output pixel_t p);
    for (int tries = 0; tries < NUM_CTX; tries++) begin
      int c = $urandom % NUM_CTX;
      if (ctx_busy[c]) begin
        for (int j = 0; j < ctx_todo[c].size(); j++) begin
          int pix = ctx_todo[c][j];
          if ((lane < 0 && !blk_outside[ctx_wt[c]][pix]) || (lane >= 0 && pix % NUM_LANES == lane)) begin
            p = make_pixel(c, pix);
            ctx_todo[c].delete(j);
            return 1;
          end
        end
      end
    end
    return 0;
  endfunction

  // a color burst starts a work tile's drain or continues it in raster order
  task automatic check_order(int n);
    if (drain_order.size() == 0) begin
      int k = tile_wt[n];
      bit full = 0;
      for (int c = 0; c < NUM_CTX; c++) full |= ctx_busy[c] && ctx_wt[c] == k && ctx_todo[c].size() == 0;
      if (n != wt_y[k] * width + wt_x[k]) fail($sformatf("tile %0d starts work tile %0d", n, k));
      if (!full) fail($sformatf("work tile %0d drained before its pixels", k));
      for (int oj = 0; oj < (1 << wt_rate[k]); oj++) begin
        for (int oi = 0; oi < (1 << wt_rate[k]); oi++) begin
          if (wt_x[k] + oi < width && wt_y[k] + oj < height) begin
            drain_order.push_back((wt_y[k] + oj) * width + wt_x[k] + oi);
          end
        end
      end
    end
    if (n != drain_order[0]) fail($sformatf("tile %0d written, expected %0d", n, drain_order[0]));
    void'(drain_order.pop_front());
  endtask

  task automatic step();
    @(negedge clk);
    cyc++;
    if (cyc > CycleLimit) begin
      $error("watchdog: cycle limit %0d reached", CycleLimit);
      $finish;
    end
    if (release_pending) begin
      rst_n = 1;
      release_pending = 0;
      open_now = 1;
    end

    // registered outputs
    if (ctx_free_valid) begin
      int c = int'(ctx_free);
      if (!ctx_busy[c] || ctx_todo[c].size() != 0) fail("context freed early");
      else if (wt_tiles_left[ctx_wt[c]] != 0) begin
        fail($sformatf("context %0d freed with %0d output tiles unsent", c, wt_tiles_left[ctx_wt[c]]));
      end else begin
        wts_freed++;
        ctx_busy[c] = 0;
      end
    end
    if (tile_done) tiles_done++;
    if (write_error) errors_seen++;
    if (hint_write_error) hint_errors_seen++;
    if (tile_done !== due_done || write_error !== due_error || hint_write_error !== due_hint_error) begin
      fail($sformatf("tile done %b, write error %b, hint write error %b, expected %b %b %b", tile_done,
                     write_error, hint_write_error, due_done, due_error, due_hint_error));
    end
    due_done = 0;
    due_error = 0;
    due_hint_error = 0;

    // work tile open
    tile_open_valid = 0;
    if (next_wt < wt_count && (open_now || ($urandom % 4) == 0)) begin
      open_now = 0;
      for (int c = 0; c < NUM_CTX; c++) begin
        if (!ctx_busy[c]) begin
          ctx_busy[c] = 1;
          ctx_wt[c] = next_wt;
          ctx_todo[c].delete();
          for (int p = 0; p < TILE_PIXELS; p++) ctx_todo[c].push_back(p);
          tile_open_valid = 1;
          tile_open.ctx = CTX_W'(c);
          tile_open.tile_x = TILES_W'(wt_x[next_wt]);
          tile_open.tile_y = TILES_W'(wt_y[next_wt]);
          tile_open.rate = rate_e'(wt_rate[next_wt]);
          next_wt++;
          break;
        end
      end
    end

    // pixels, offered from the cycle after the open
    if (!fin_hold && ($urandom % 3) != 0) begin
      pixel_t p;
      if (pick_pixel(-1, p)) begin
        fin_hold = 1;
        fin_px   = p;
      end
    end
    fin_valid = fin_hold;
    for (int k = 0; k < NUM_LANES; k++) begin
      if (!const_hold[k] && ($urandom % 2) != 0) begin
        pixel_t p;
        if (pick_pixel(k, p)) begin
          const_hold[k] = 1;
          const_px[k]   = p;
          outside_sent += p.outside;
        end
      end
      const_valid[k] = const_hold[k];
    end

    // axi
    aw_ready = ((cyc / 500) % 2) ? ($urandom % 12) == 0 : ($urandom % 3) != 0;
    if (aw_valid && aw_ready) begin
      burst_t b;
      longint offset;
      int size;
      b.depth = aw.len == 8'd15;
      b.hint = aw.len == 8'd0;
      size = b.hint ? 32 : b.depth ? 512 : 2048;
      offset = b.hint ? aw.addr - cfg.hint_base : b.depth ? aw.addr - cfg.depth_base : aw.addr - cfg.rgba_base;
      b.tile = int'(offset / size);
      b.beats = int'(aw.len) + 1;
      if (offset % size != 0 || b.tile >= tiles || !(aw.len == 8'd0 || aw.len == 8'd15 || aw.len == 8'd63)) begin
        fail($sformatf("bad write address %h len %0d", aw.addr, aw.len));
      end else if (b.hint && !cfg.hint_write) begin
        fail($sformatf("hint burst of tile %0d with hint writing off", b.tile));
      end else if (b.hint && !(aw_next_kind == 2 && aw_next_tile == b.tile)) begin
        fail($sformatf("hint burst of tile %0d out of place", b.tile));
      end else if (b.hint) begin
        hint_bursts++;
        aw_next_kind = 0;
      end else if (!b.depth) begin
        if (aw_next_kind != 0) fail($sformatf("color burst of tile %0d before the bursts of tile %0d", b.tile, aw_next_tile));
        if (tile_started[b.tile]) fail($sformatf("tile %0d written twice", b.tile));
        tile_started[b.tile] = 1;
        check_order(b.tile);
        aw_next_kind = 1;
        aw_next_tile = b.tile;
      end else if (!tile_started[b.tile] || tile_sent[b.tile] || !(aw_next_kind == 1 && aw_next_tile == b.tile)) begin
        fail($sformatf("depth burst of tile %0d out of place", b.tile));
      end else begin
        aw_next_kind = cfg.hint_write ? 2 : 0;
      end
      aw_queue.push_back(b);
    end
    w_ready = ((cyc / 700) % 3) == 0 ? 1'b1 : ($urandom % 4) != 0;
    if (w_valid && w_ready) begin
      if (aw_queue.size() == 0) begin
        fail("W beat before its address");
      end else begin
        burst_t b = aw_queue[0];
        logic [255:0] expected = '0;
        if (b.tile < tiles) begin
          if (b.hint) begin
            expected = expect_hint_beat(b.tile);
          end else if (b.depth) begin
            for (int x = 0; x < 16; x++) expected[16*x+:16] = expect_depth(b.tile, 16 * w_beat + x);
          end else begin
            for (int j = 0; j < 4; j++) expected[64*j+:64] = expect_rgba(b.tile, 4 * w_beat + j);
          end
        end
        if (w.data !== expected) begin
          fail($sformatf("tile %0d %s beat %0d data %h expected %h", b.tile, b.hint ? "hint" : b.depth ? "depth" : "color",
                         w_beat, w.data, expected));
        end
        if (w.last !== (w_beat == b.beats - 1)) fail("wlast misplaced");
        w_beat++;
        if (w_beat == b.beats) begin
          bit e = error_now || ($urandom % 10) == 0;
          bit last = b.hint || (b.depth && !cfg.hint_write);
          if (b.tile == multi_error_tile && !b.depth && !b.hint) begin
            e = 1;
            multi_error_sent = 1;
          end
          if (b.hint && hint_error_now) begin
            e = 1;
            hint_error_now = 0;
          end
          w_beat = 0;
          void'(aw_queue.pop_front());
          b_due.push_back(cyc + 1 + $urandom_range(30));
          b_error.push_back(e);
          b_hint.push_back(b.hint);
          b_tile_last.push_back(last);
          error_now = 0;
          if (last && b.tile < tiles) begin
            tile_sent[b.tile] = 1;
            wt_tiles_left[tile_wt[b.tile]]--;
          end
        end
      end
    end
    b_valid = 0;
    if (b_due.size() != 0 && b_due[0] <= cyc && ($urandom % 2) == 0) begin
      bit e = b_error.pop_front();
      bit h = b_hint.pop_front();
      due_done = b_tile_last.pop_front();
      void'(b_due.pop_front());
      b_valid = 1;
      b_resp  = e ? 2'($urandom_range(2, 3)) : 2'b00;
      errors_sent += e;
      hint_errors_sent += e && h;
      due_error = e;
      due_hint_error = e && h;
    end
    if (b_ready !== 1'b1 && b_valid) fail("B response not taken");

    #1;
    if (fin_valid && fin_ready) fin_hold = 0;
    for (int k = 0; k < NUM_LANES; k++) begin
      if (const_valid[k] && const_ready[k]) const_hold[k] = 0;
    end
  endtask

  // an empty model for a new frame, as after a reset of the block and its subordinate
  task automatic clear_model();
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_busy[c] = 0;
      ctx_todo[c].delete();
    end
    for (int k = 0; k < NUM_LANES; k++) const_hold[k] = 0;
    fin_hold = 0;
    next_wt = 0;
    wts_freed = 0;
    tiles_done = 0;
    errors_sent = 0;
    errors_seen = 0;
    outside_sent = 0;
    w_beat = 0;
    aw_queue.delete();
    b_due.delete();
    b_error.delete();
    b_hint.delete();
    b_tile_last.delete();
    drain_order.delete();
    hint_bursts = 0;
    hint_errors_sent = 0;
    hint_errors_seen = 0;
    hint_error_now = 0;
    aw_next_kind = 0;
    aw_next_tile = -1;
    due_done = 0;
    due_error = 0;
    due_hint_error = 0;
    tile_open_valid = 0;
    const_valid = '0;
    fin_valid = 0;
    aw_ready = 0;
    w_ready = 0;
    b_valid = 0;
    b_resp = '0;
  endtask

  task automatic set_frame(int w_tiles, int h_tiles, int mode, bit hints);
    build_frame(w_tiles, h_tiles, mode);
    cfg.width_tiles = TILES_W'(w_tiles);
    cfg.height_tiles = TILES_W'(h_tiles);
    cfg.rgba_base = {8'($urandom), $urandom} & ~40'hFFF;
    cfg.depth_base = {8'($urandom), $urandom} & ~40'hFFF;
    cfg.hint_write = hints;
    cfg.hint_base = {8'($urandom), $urandom} & ~40'hFFF;
  endtask

  // reset asserted away from the clock edge; no output may show a transfer or an event in reset
  task automatic reset_block(int cycles);
    @(negedge clk);
    #2;
    rst_n = 0;
    clear_model();
    repeat (cycles) begin
      @(negedge clk);
      cyc++;
      if (aw_valid || w_valid) fail("AXI valid in reset");
      if (ctx_free_valid || tile_done || write_error || hint_write_error) fail("tile event in reset");
    end
  endtask

  // the frame start of the next frame, with its size and rates
  task automatic next_frame(int w_tiles, int h_tiles, int mode, bit hints);
    @(negedge clk);
    cyc++;
    frame_start = 1;
    clear_model();
    set_frame(w_tiles, h_tiles, mode, hints);
    @(negedge clk);
    cyc++;
    frame_start = 0;
  endtask

  // a whole frame; after a reset its first work tile is opened in the first cycle out of it
  task automatic run_frame(string name, bit after_reset);
    int rate_tiles[3] = '{0, 0, 0};
    release_pending = after_reset;
    open_now = 1;
    error_now = 1;
    hint_error_now = cfg.hint_write;
    while (tiles_done < tiles) begin
      step();
      if (cyc > CycleLimit - 1000) break;
    end
    repeat (10) step();
    if (wts_freed != wt_count || tiles_done != tiles) begin
      fail($sformatf("%s: work tiles freed %0d of %0d, output tiles done %0d of %0d", name, wts_freed,
                     wt_count, tiles_done, tiles));
    end
    for (int t = 0; t < tiles; t++) begin
      if (!tile_sent[t]) fail($sformatf("%s: tile %0d not written", name, t));
    end
    if (errors_sent == 0) fail($sformatf("%s: no error response sent", name));
    if (multi_error_tile >= 0 && !multi_error_sent) fail($sformatf("%s: no error inside a work tile", name));
    if (errors_seen != errors_sent) begin
      fail($sformatf("%s: write errors %0d of %0d", name, errors_seen, errors_sent));
    end
    if (hint_bursts != (cfg.hint_write ? tiles : 0)) begin
      fail($sformatf("%s: %0d hint bursts for %0d tiles, hint writing %b", name, hint_bursts, tiles,
                     cfg.hint_write));
    end
    if (cfg.hint_write && hint_errors_sent == 0) fail($sformatf("%s: no error response on a hint burst", name));
    if (hint_errors_seen != hint_errors_sent) begin
      fail($sformatf("%s: hint write errors %0d of %0d", name, hint_errors_seen, hint_errors_sent));
    end
    for (int k = 0; k < wt_count; k++) rate_tiles[wt_rate[k]]++;
    $display("tb_writeback: %s: %0d x %0d tiles, work tiles at rate 1/2/4 %0d/%0d/%0d, outside pixels %0d, error responses %0d, hint bursts %0d with %0d errors, cycle %0d",
             name, width, height, rate_tiles[0], rate_tiles[1], rate_tiles[2], outside_sent, errors_sent,
             hint_bursts, hint_errors_sent, cyc);
  endtask

  initial begin
    int seed;
    int busy_tiles;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    cfg = '0;
    release_pending = 0;
    open_now = 0;
    error_now = 0;
    frame_start = 0;
    rst_n = 0;
    clear_model();
    set_frame(5, 4, 0, 0);
    repeat (3) @(negedge clk);
    run_frame("full rate", 1);

    next_frame(MaxWidth, MaxHeight, 3, 0);
    run_frame("mixed rates", 0);
    next_frame(6, 5, 1, 0);
    run_frame("rate 2", 0);
    next_frame(MaxWidth, MaxHeight, 2, 0);
    run_frame("rate 4", 0);
    next_frame(3, 2, 2, 0);
    run_frame("rate 4, one work tile", 0);

    // frames writing hints, and one without after them
    next_frame(5, 4, 0, 1);
    run_frame("full rate with hints", 0);
    next_frame(MaxWidth, MaxHeight, 3, 1);
    run_frame("mixed rates with hints", 0);
    next_frame(6, 5, 1, 1);
    run_frame("rate 2 with hints", 0);
    next_frame(MaxWidth, MaxHeight, 2, 1);
    run_frame("rate 4 with hints", 0);
    next_frame(3, 2, 2, 1);
    run_frame("rate 4, one work tile, with hints", 0);
    next_frame(6, 5, 3, 0);
    run_frame("mixed rates after hints", 0);

    // reset with tiles open, bursts issued and responses due
    next_frame(MaxWidth, MaxHeight, 3, 1);
    busy_tiles = 2 + $urandom % 20;
    open_now = 1;
    while (!(tiles_done >= busy_tiles && aw_queue.size() != 0 && b_due.size() != 0)) begin
      step();
      if (cyc > CycleLimit / 2) begin
        fail("no traffic to reset in");
        break;
      end
    end
    $display("tb_writeback: reset at cycle %0d, %0d tiles done, %0d bursts open, %0d responses due", cyc,
             tiles_done, aw_queue.size(), b_due.size());
    reset_block(3 + $urandom % 4);
    set_frame(MaxWidth, MaxHeight, 3, 0);
    run_frame("mixed rates after reset", 1);
    next_frame(MaxWidth, MaxHeight, 3, 1);
    run_frame("mixed rates with hints after reset", 0);
    next_frame(1, 1, 0, 0);

    if (errors != 0) $error("tb_writeback: %0d errors", errors);
    else $display("tb_writeback: PASS");
    $finish;
  end

endmodule
