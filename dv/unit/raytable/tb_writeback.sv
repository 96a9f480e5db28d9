module tb_writeback;

  import ftb_pkg::*;

  parameter int unsigned WidthTiles = 5;
  parameter int unsigned HeightTiles = 4;

  localparam int unsigned Tiles = WidthTiles * HeightTiles;
  localparam longint CycleLimit = 200_000;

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

  // image as sent
  logic [63:0] img_rgba[Tiles][TILE_PIXELS];
  logic [15:0] img_depth[Tiles][TILE_PIXELS];

  // contexts and their pixels still to send
  bit ctx_busy[NUM_CTX];
  int ctx_tile[NUM_CTX];
  int ctx_todo[NUM_CTX][$];
  int next_tile;
  int tiles_freed;
  int tiles_done;
  int errors_sent;
  int errors_seen;
  bit tile_freed[Tiles];

  // address and data channels
  typedef struct {
    int tile;
    bit depth;
    int beats;
  } burst_t;
  burst_t aw_queue[$];
  int w_beat;
  longint b_due[$];
  bit b_error[$];

  bit const_hold[NUM_LANES];
  bit fin_hold;
  int fin_ctx;

  // reset release and the accesses forced into its first cycle
  bit release_pending;
  bit open_now;
  bit error_now;

  function automatic pixel_t make_pixel(int c, int pix);
    pixel_t p;
    p.ctx   = CTX_W'(c);
    p.pix   = PIX_W'(pix);
    p.rgba  = img_rgba[ctx_tile[c]][pix];
    p.depth = img_depth[ctx_tile[c]][pix];
    return p;
  endfunction

  // take a random pending pixel of lane k from any context
  function automatic bit pick_pixel(int lane, output pixel_t p);
    for (int tries = 0; tries < NUM_CTX; tries++) begin
      int c = $urandom % NUM_CTX;
      if (ctx_busy[c]) begin
        for (int j = 0; j < ctx_todo[c].size(); j++) begin
          if (lane < 0 || ctx_todo[c][j] % NUM_LANES == lane) begin
            p = make_pixel(c, ctx_todo[c][j]);
            ctx_todo[c].delete(j);
            return 1;
          end
        end
      end
    end
    return 0;
  endfunction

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
      else if (tile_freed[ctx_tile[c]]) fail("tile freed twice");
      else begin
        tile_freed[ctx_tile[c]] = 1;
        tiles_freed++;
        ctx_busy[c] = 0;
      end
    end
    if (tile_done) tiles_done++;
    if (write_error) errors_seen++;

    // tile open
    tile_open_valid = 0;
    if (next_tile < Tiles && (open_now || ($urandom % 4) == 0)) begin
      open_now = 0;
      for (int c = 0; c < NUM_CTX; c++) begin
        if (!ctx_busy[c]) begin
          ctx_busy[c] = 1;
          ctx_tile[c] = next_tile;
          ctx_todo[c].delete();
          for (int p = 0; p < TILE_PIXELS; p++) ctx_todo[c].push_back(p);
          tile_open_valid = 1;
          tile_open.ctx = CTX_W'(c);
          tile_open.tile_x = TILES_W'(next_tile % WidthTiles);
          tile_open.tile_y = TILES_W'(next_tile / WidthTiles);
          next_tile++;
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
        end
      end
      const_valid[k] = const_hold[k];
    end

    // axi
    aw_ready = ((cyc / 500) % 2) ? ($urandom % 12) == 0 : ($urandom % 3) != 0;
    if (aw_valid && aw_ready) begin
      burst_t b;
      longint offset;
      b.depth = aw.len == 8'd15;
      offset  = b.depth ? aw.addr - cfg.depth_base : aw.addr - cfg.rgba_base;
      b.tile  = int'(offset / (b.depth ? 512 : 2048));
      b.beats = b.depth ? 16 : 64;
      if (offset % (b.depth ? 512 : 2048) != 0 || b.tile >= Tiles
          || !(aw.len == 8'd15 || aw.len == 8'd63)) begin
        fail($sformatf("bad write address %h len %0d", aw.addr, aw.len));
      end
      aw_queue.push_back(b);
    end
    w_ready = ($urandom % 4) != 0;
    if (w_valid && w_ready) begin
      if (aw_queue.size() == 0) begin
        fail("W beat before its address");
      end else begin
        burst_t b = aw_queue[0];
        logic [255:0] expected = '0;
        if (b.depth) begin
          for (int x = 0; x < 16; x++) expected[16*x+:16] = img_depth[b.tile][16*w_beat+x];
        end else begin
          for (int j = 0; j < 4; j++) expected[64*j+:64] = img_rgba[b.tile][4*w_beat+j];
        end
        if (w.data !== expected) fail($sformatf("tile %0d beat %0d data", b.tile, w_beat));
        if (w.last !== (w_beat == b.beats - 1)) fail("wlast misplaced");
        w_beat++;
        if (w_beat == b.beats) begin
          w_beat = 0;
          void'(aw_queue.pop_front());
          b_due.push_back(cyc + 1 + $urandom_range(30));
          b_error.push_back(error_now || ($urandom % 10) == 0);
          error_now = 0;
        end
      end
    end
    b_valid = 0;
    if (b_due.size() != 0 && b_due[0] <= cyc && ($urandom % 2) == 0) begin
      bit e = b_error.pop_front();
      void'(b_due.pop_front());
      b_valid = 1;
      b_resp  = e ? 2'($urandom_range(2, 3)) : 2'b00;
      errors_sent += e;
    end

    #1;
    if (fin_valid && fin_ready) fin_hold = 0;
    for (int k = 0; k < NUM_LANES; k++) begin
      if (const_valid[k] && const_ready[k]) const_hold[k] = 0;
    end
  endtask

  // a new image and an empty model, as after a reset of the block and its subordinate
  task automatic clear_model();
    for (int t = 0; t < Tiles; t++) begin
      for (int p = 0; p < TILE_PIXELS; p++) begin
        img_rgba[t][p]  = {$urandom, $urandom};
        img_depth[t][p] = 16'($urandom);
      end
      tile_freed[t] = 0;
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_busy[c] = 0;
      ctx_todo[c].delete();
    end
    for (int k = 0; k < NUM_LANES; k++) const_hold[k] = 0;
    fin_hold = 0;
    next_tile = 0;
    tiles_freed = 0;
    tiles_done = 0;
    errors_sent = 0;
    errors_seen = 0;
    w_beat = 0;
    aw_queue.delete();
    b_due.delete();
    b_error.delete();
    tile_open_valid = 0;
    const_valid = '0;
    fin_valid = 0;
    aw_ready = 0;
    w_ready = 0;
    b_valid = 0;
    b_resp = '0;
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
      if (ctx_free_valid || tile_done || write_error) fail("tile event in reset");
    end
  endtask

  // a whole frame after the reset, its first tile opened in the first cycle out of reset
  task automatic run_frame(string name);
    release_pending = 1;
    error_now = 1;
    while (tiles_done < Tiles) begin
      step();
      if (cyc > CycleLimit - 1000) break;
    end
    repeat (10) step();
    if (tiles_freed != Tiles || tiles_done != Tiles) begin
      fail($sformatf("%s: tiles freed %0d done %0d of %0d", name, tiles_freed, tiles_done, Tiles));
    end
    if (errors_sent == 0) fail($sformatf("%s: no error response sent", name));
    if (errors_seen != errors_sent) begin
      fail($sformatf("%s: write errors %0d of %0d", name, errors_seen, errors_sent));
    end
    $display("tb_writeback: %s: tiles %0d, error responses %0d, cycle %0d", name, Tiles, errors_sent, cyc);
  endtask

  initial begin
    int seed;
    int busy_tiles;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    cfg = '0;
    cfg.width_tiles = TILES_W'(WidthTiles);
    cfg.height_tiles = TILES_W'(HeightTiles);
    cfg.rgba_base = {8'($urandom), $urandom} & ~40'hFFF;
    cfg.depth_base = {8'($urandom), $urandom} & ~40'hFFF;
    release_pending = 0;
    open_now = 0;
    error_now = 0;
    frame_start = 0;
    rst_n = 0;
    clear_model();
    repeat (3) @(negedge clk);
    run_frame("frame");

    // reset with tiles open, bursts issued and responses due
    frame_start = 1;
    @(negedge clk);
    frame_start = 0;
    clear_model();
    busy_tiles = 2 + $urandom % (Tiles / 2);
    release_pending = 1;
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
    run_frame("frame after reset");

    if (errors != 0) $error("tb_writeback: %0d errors", errors);
    else $display("tb_writeback: PASS");
    $finish;
  end

endmodule
