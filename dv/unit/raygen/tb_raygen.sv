module tb_raygen;
  import ftb_pkg::*;

  localparam int unsigned FrameWords = 41;
  localparam int unsigned MaxRays = 1 << 19;
  localparam int unsigned MaxTiles = 1 << 12;
  localparam int unsigned FrameCycleLimit = 400_000;
  localparam int unsigned RayW = $bits(ray_t);
  localparam int unsigned ReportLimit = 8;
  localparam int unsigned HintWordW = FIX_W + 16;

  logic clk_i = 1'b0;
  logic rst_ni;

  always #1 clk_i = ~clk_i;

  frame_cfg_t                             cfg;
  occ_box_t                               occ_box;
  logic                                   frame_start;
  logic                                   grant_valid;
  logic                                   grant_ready;
  logic       [    CTX_W-1:0]             grant_ctx;
  logic                                   tile_open_valid;
  tile_open_t                             tile_open;
  logic                                   ray_valid;
  logic                                   ray_ready;
  ray_t       [NUM_LANES-1:0]             ray;
  logic       [NUM_LANES-1:0]             hint_valid;
  logic       [NUM_LANES-1:0]             hint_ready;
  logic       [NUM_LANES-1:0][HINT_W-1:0] hint;
  logic       [     LANE_W:0]             perf_hinted;
  logic       [   SKIP_W-1:0]             perf_hint_skipped;

  ftb_raygen dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cfg_i              (cfg),
      .occ_box_i          (occ_box),
      .frame_start_i      (frame_start),
      .ctx_grant_valid_i  (grant_valid),
      .ctx_grant_ready_o  (grant_ready),
      .ctx_grant_i        (grant_ctx),
      .tile_open_valid_o  (tile_open_valid),
      .tile_open_o        (tile_open),
      .ray_valid_o        (ray_valid),
      .ray_ready_i        (ray_ready),
      .ray_o              (ray),
      .hint_valid_i       (hint_valid),
      .hint_ready_o       (hint_ready),
      .hint_i             (hint),
      .perf_hinted_o      (perf_hinted),
      .perf_hint_skipped_o(perf_hint_skipped)
  );

  logic [RayW-1:0] expect_mem[MaxRays];
  logic [31:0] expect_tile[MaxTiles];
  logic [HintWordW-1:0] expect_hint[MaxRays];
  logic [CTX_W-1:0] tile_ctx[MaxTiles];

  // testbench state, written at the rising edge only
  int unsigned errors = 0;
  int unsigned cycle = 0;
  int unsigned ready_pct = 100;
  int unsigned grant_pct = 100;
  int unsigned hint_pct = 100;
  bit hint_late = 1'b0;
  bit hint_open = 1'b0;
  int unsigned frame_tiles = 0;
  int unsigned tile_base = 0;
  int unsigned ray_base = 0;
  int unsigned frame_rays = 0;
  int unsigned rays_seen = 0;
  int unsigned tiles_opened = 0;
  int unsigned first_pop = 0;
  int unsigned last_pop = 0;
  logic [NUM_CTX-1:0] ctx_free = '1;
  int unsigned hints_given[NUM_LANES] = '{default: 0};

  task automatic report(input string text);
    errors++;
    if (errors <= ReportLimit) begin
      $display("tb_raygen: cycle %0d: %s", cycle, text);
    end
  endtask

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
  end

  // context grants, the payload held until taken
  logic grant_taken = 1'b0;

  always @(posedge clk_i) begin
    grant_taken <= rst_ni && grant_valid && grant_ready;
    if (rst_ni && grant_valid && grant_ready) begin
      ctx_free[grant_ctx] <= 1'b0;
    end
  end

  always @(negedge clk_i) begin
    if (!rst_ni) begin
      grant_valid <= 1'b0;
      grant_ctx   <= '0;
    end else if (!grant_valid || grant_taken) begin
      grant_valid <= 1'b0;
      if ((ctx_free != '0) && (($urandom % 100) < grant_pct)) begin
        int unsigned pick;
        pick = $urandom % NUM_CTX;
        while (!ctx_free[pick]) begin
          pick = (pick + 1) % NUM_CTX;
        end
        grant_valid <= 1'b1;
        grant_ctx   <= CTX_W'(pick);
      end
    end
  end

  // ray table side
  always @(negedge clk_i) begin
    ray_ready <= rst_ni && (($urandom % 100) < ready_pct);
  end

  // hint supply, one hint per ray of each lane in emission order while reading, the payload held
  // until taken; a late supply offers the hint of a ray that misses only once that ray has been
  // handed over, so the ray has passed without it
  logic [NUM_LANES-1:0] hint_taken = '0;

  always @(posedge clk_i) begin
    for (int k = 0; k < NUM_LANES; k++) begin
      hint_taken[k] <= rst_ni && hint_valid[k] && hint_ready[k];
      if (rst_ni && hint_valid[k] && hint_ready[k]) begin
        hints_given[k] <= hints_given[k] + 1;
      end
    end
    if (rst_ni && hint_open && !cfg.hint_read && (hint_ready != '0)) begin
      report($sformatf("hint ready %b while reading is off", hint_ready));
    end
  end

  always @(negedge clk_i) begin
    for (int k = 0; k < NUM_LANES; k++) begin
      if (!rst_ni) begin
        hint_valid[k] <= 1'b0;
        hint[k]       <= '0;
      end else if (!hint_valid[k] || hint_taken[k]) begin
        int unsigned next;
        int unsigned index;
        ray_t        target;
        next   = hints_given[k];
        index  = ray_base + NUM_LANES * next + k;
        target = expect_mem[index];
        hint_valid[k] <= 1'b0;
        if (hint_open && cfg.hint_read && (NUM_LANES * next < frame_rays) && (($urandom % 100) < hint_pct)
            && (!hint_late || target.hit || (rays_seen > index))) begin
          hint_valid[k] <= 1'b1;
          hint[k]       <= HINT_W'(expect_hint[index]);
        end
      end
    end
  end

  // work tiles open in the walk order of the model, each with its rate, reported the cycle
  // after their grant
  logic             granted_q;
  logic [CTX_W-1:0] granted_ctx_q;

  always @(posedge clk_i) begin
    granted_q     <= rst_ni && grant_valid && grant_ready;
    granted_ctx_q <= grant_ctx;
    if (rst_ni && granted_q && !tile_open_valid) begin
      report($sformatf("grant of ctx %0d without its tile open", granted_ctx_q));
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && tile_open_valid) begin
      logic [31:0] want;
      want = expect_tile[tile_base+tiles_opened];
      if (!granted_q || (tile_open.ctx != granted_ctx_q)) begin
        report($sformatf("tile open without its grant, ctx %0d", tile_open.ctx));
      end
      if (tiles_opened >= frame_tiles) begin
        report("tile open beyond the frame");
      end else if ((tile_open.tile_x != TILES_W'(want[23:16]))
          || (tile_open.tile_y != TILES_W'(want[15:8])) || (tile_open.rate != rate_e'(want[1:0]))) begin
        report($sformatf(
               "work tile %0d opened as (%0d, %0d) rate %0d, want (%0d, %0d) rate %0d",
               tiles_opened,
               tile_open.tile_x,
               tile_open.tile_y,
               tile_open.rate,
               want[23:16],
               want[15:8],
               want[1:0]
               ));
      end
      tile_ctx[tiles_opened] <= tile_open.ctx;
      tiles_opened <= tiles_opened + 1;
    end
  end

  // rays against the expected stream
  always @(posedge clk_i) begin
    if (rst_ni && ray_valid && ray_ready) begin
      int unsigned local_ray;
      int unsigned tile;
      local_ray = rays_seen - ray_base;
      tile = local_ray / TILE_PIXELS;
      if (local_ray >= frame_rays) begin
        report("ray beyond the frame");
      end else begin
        int unsigned hinted;
        longint      skipped;
        hinted  = 0;
        skipped = 0;
        for (int k = 0; k < NUM_LANES; k++) begin
          logic [FIX_W-1:0] skip;
          skip = expect_hint[rays_seen+k][HintWordW-1:16];
          hinted += int'(skip != '0);
          skipped += longint'(skip);
        end
        if ((int'(perf_hinted) != hinted) || (longint'(perf_hint_skipped) != skipped)) begin
          report($sformatf(
                 "bundle of ray %0d counted %0d hinted rays and %0d skipped, want %0d and %0d",
                 rays_seen,
                 perf_hinted,
                 perf_hint_skipped,
                 hinted,
                 skipped
                 ));
        end
        if (tile >= tiles_opened) begin
          report($sformatf("ray of tile %0d before its grant", tile));
        end
        for (int k = 0; k < NUM_LANES; k++) begin
          ray_t got;
          got = ray[k];
          if (got.ctx != tile_ctx[tile]) begin
            report(
                $sformatf(
                "ray %0d lane %0d ctx %0d, tile ctx %0d", rays_seen + k, k, got.ctx, tile_ctx[tile]
                ));
          end
          got.ctx = '0;
          if (got !== expect_mem[rays_seen+k]) begin
            report($sformatf(
                   "ray %0d lane %0d\n  got  %h\n  want %h",
                   rays_seen + k,
                   k,
                   got,
                   expect_mem[rays_seen+k]
                   ));
          end
        end
        if ((local_ray % TILE_PIXELS) == TILE_PIXELS - NUM_LANES) begin
          ctx_free[ray[0].ctx] <= 1'b1;
        end
      end
      if (local_ray == 0) begin
        first_pop <= cycle;
      end
      last_pop  <= cycle;
      rays_seen <= rays_seen + NUM_LANES;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && !(ray_valid && ray_ready) && ((perf_hinted != '0) || (perf_hint_skipped != '0))) begin
      report("hint counts without a handover");
    end
  end

  // frames
  initial begin
    string frames_path;
    string rays_path;
    string tiles_path;
    string hints_path;
    int fd;
    int unsigned words[FrameWords];
    int unsigned frames;
    bit full_rate;

    if (!$value$plusargs(
            "frames=%s", frames_path
        ) || !$value$plusargs(
            "rays=%s", rays_path
        ) || !$value$plusargs(
            "tiles=%s", tiles_path
        ) || !$value$plusargs(
            "hints=%s", hints_path
        )) begin
      $fatal(1, "tb_raygen: +frames=, +tiles=, +rays= and +hints= are required");
    end
    $readmemh(hints_path, expect_hint);
    $readmemh(rays_path, expect_mem);
    $readmemh(tiles_path, expect_tile);
    fd = $fopen(frames_path, "r");
    if (fd == 0) begin
      $fatal(1, "tb_raygen: cannot open %s", frames_path);
    end

    cfg = '0;
    occ_box = '0;
    frame_start = 1'b0;
    rst_ni = 1'b0;
    repeat (4) @(negedge clk_i);
    rst_ni = 1'b1;
    repeat (2) @(negedge clk_i);

    frames = 0;
    forever begin
      int count;
      count = 0;
      for (int i = 0; i < FrameWords; i++) begin
        if ($fscanf(fd, "%h", words[i]) == 1) begin
          count++;
        end
      end
      if (count == 0) begin
        break;
      end
      if (count != FrameWords) begin
        $fatal(1, "tb_raygen: frame %0d has %0d words", frames, count);
      end

      cfg = '0;
      cfg.width_tiles = TILES_W'(words[0]);
      cfg.height_tiles = TILES_W'(words[1]);
      cfg.cx = 16'(words[2]);
      cfg.cy = 16'(words[3]);
      cfg.inv_fx = FIX_W'(words[4]);
      cfg.inv_fy = FIX_W'(words[5]);
      for (int i = 0; i < 3; i++) begin
        for (int j = 0; j < 3; j++) begin
          cfg.rot[i][j] = FIX_W'(words[6+3*i+j]);
        end
        cfg.trans[i] = FIX_W'(words[15+i]);
      end
      cfg.hint_read = words[34] != 0;
      cfg.margin = FIX_W'(words[35]);
      cfg.dt = FIX_W'(words[36]);
      hint_pct = words[37];
      hint_late = words[38] != 0;
      cfg.proposal = words[39] != 0;
      cfg.prop_p = PROP_P_W'(words[40]);
      // other fields are not read by the ray generator and carry noise
      cfg.seg_table = $urandom;
      cfg.rgba_base = {$urandom, $urandom};
      occ_box.empty = words[21] != 0;
      for (int i = 0; i < 3; i++) begin
        occ_box.lo[i] = BOX_W'(words[22+i]);
        occ_box.hi[i] = BOX_W'(words[25+i]);
      end
      cfg.fov_enable = words[28] != 0;
      cfg.gaze_x = GAZE_W'(words[29]);
      cfg.gaze_y = GAZE_W'(words[30]);
      cfg.radius1 = RADIUS_W'(words[31]);
      cfg.radius2 = RADIUS_W'(words[32]);
      ready_pct = words[18];
      grant_pct = words[19];
      full_rate = words[20] != 0;
      frame_tiles = words[33];
      frame_rays = frame_tiles * TILE_PIXELS;
      tiles_opened = 0;
      hints_given = '{default: 0};

      @(negedge clk_i);
      frame_start = 1'b1;
      @(negedge clk_i);
      frame_start = 1'b0;
      hint_open   = 1'b1;

      if (frame_rays == 0) begin
        repeat (200) begin
          @(negedge clk_i);
          if (grant_ready) begin
            report("context requested in an empty frame");
          end
        end
      end else begin
        int unsigned waited;
        waited = 0;
        // the frame ends once its rays are out and, while reading, every hint is handed over
        while (((rays_seen - ray_base < frame_rays) || (cfg.hint_read && (hints_given.sum()
            != frame_rays))) && (waited < FrameCycleLimit)) begin
          @(negedge clk_i);
          waited++;
        end
        if (waited >= FrameCycleLimit) begin
          $error("tb_raygen: watchdog, frame %0d stopped at %0d of %0d rays, %0d hints taken",
                 frames, rays_seen - ray_base, frame_rays, hints_given.sum());
          $finish;
        end
      end
      hint_open = 1'b0;
      repeat (8) @(negedge clk_i);

      if (tiles_opened != frame_tiles) begin
        report($sformatf("frame %0d opened %0d of %0d work tiles", frames, tiles_opened, frame_tiles
               ));
      end
      if (rays_seen - ray_base != frame_rays) begin
        report($sformatf("frame %0d emitted %0d rays", frames, rays_seen - ray_base));
      end
      if (hints_given.sum() != (cfg.hint_read ? frame_rays : 0)) begin
        report($sformatf("frame %0d took %0d hints", frames, hints_given.sum()));
      end
      if (full_rate && (last_pop - first_pop != frame_rays / NUM_LANES - 1)) begin
        report($sformatf(
               "frame %0d took %0d cycles for %0d bundles",
               frames,
               last_pop - first_pop + 1,
               frame_rays / NUM_LANES
               ));
      end
      ray_base = rays_seen;
      tile_base += frame_tiles;
      frames++;
      repeat ($urandom % 6) @(negedge clk_i);
    end

    if (!$isunknown(expect_mem[ray_base])) begin
      report("the rays file holds more rays than the frames");
    end
    if (!$isunknown(expect_hint[ray_base])) begin
      report("the hints file holds more rays than the frames");
    end
    if (!$isunknown(expect_tile[tile_base])) begin
      report("the tiles file holds more work tiles than the frames");
    end
    $display("tb_raygen: %0d frames, %0d rays, %0d errors", frames, rays_seen, errors);
    if (errors != 0) begin
      $error("tb_raygen: FAILED");
    end else begin
      $display("tb_raygen: PASSED");
    end
    $finish;
  end

endmodule
