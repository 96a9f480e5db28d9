module tb_hint;
  import ftb_pkg::*;

  localparam int unsigned FrameCycleLimit = 2_000_000;
  localparam int unsigned QuietCycles = 40;
  localparam int unsigned ReportLimit = 10;
  localparam int unsigned ArReadyPercent = 80;
  localparam int unsigned RValidPercent = 85;

  logic clk_i = 1'b0;
  logic rst_ni;

  always #1 clk_i = ~clk_i;

  frame_cfg_t                             cfg;
  logic                                   frame_start;
  logic                                   hint_ar_valid;
  logic                                   hint_ar_ready;
  axi_addr_t                              hint_ar;
  logic                                   hint_r_valid;
  logic                                   hint_r_ready;
  axi_rdata_t                             hint_r;
  logic       [NUM_LANES-1:0]             hint_valid;
  logic       [NUM_LANES-1:0]             hint_ready;
  logic       [NUM_LANES-1:0][HINT_W-1:0] hint;
  logic                                   read_error;
  logic                                   idle;

  ftb_hint_reader dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg),
      .frame_start_i(frame_start),
      .ar_valid_o   (hint_ar_valid),
      .ar_ready_i   (hint_ar_ready),
      .ar_o         (hint_ar),
      .r_valid_i    (hint_r_valid),
      .r_ready_o    (hint_r_ready),
      .r_i          (hint_r),
      .hint_valid_o (hint_valid),
      .hint_ready_i (hint_ready),
      .hint_o       (hint),
      .read_error_o (read_error),
      .idle_o       (idle)
  );

  // the AXI unit with the other clients quiet
  logic       [  AXI_ID_W-1:0] arid;
  logic       [AXI_ADDR_W-1:0] araddr;
  logic       [ AXI_LEN_W-1:0] arlen;
  logic       [           2:0] arsize;
  logic       [           1:0] arburst;
  logic                        arvalid;
  logic                        arready;
  logic       [  AXI_ID_W-1:0] rid;
  logic       [AXI_DATA_W-1:0] rdata;
  logic       [           1:0] rresp;
  logic                        rlast;
  logic                        rvalid;
  logic                        rready;
  logic                        desc_ar_ready;
  logic                        desc_r_valid;
  axi_rdata_t                  desc_r;
  logic                        scene_ar_ready;
  logic                        scene_r_valid;
  axi_rdata_t                  scene_r;
  logic                        pixel_aw_ready;
  logic                        pixel_w_ready;
  logic                        pixel_b_valid;
  logic       [           1:0] pixel_b_resp;
  logic                        awvalid;
  logic                        wvalid;
  logic                        bready;

  ftb_axi u_axi (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .desc_ar_valid_i (1'b0),
      .desc_ar_ready_o (desc_ar_ready),
      .desc_ar_i       ('0),
      .desc_r_valid_o  (desc_r_valid),
      .desc_r_ready_i  (1'b1),
      .desc_r_o        (desc_r),
      .scene_ar_valid_i(1'b0),
      .scene_ar_ready_o(scene_ar_ready),
      .scene_ar_i      ('0),
      .scene_r_valid_o (scene_r_valid),
      .scene_r_ready_i (1'b1),
      .scene_r_o       (scene_r),
      .hint_ar_valid_i (hint_ar_valid),
      .hint_ar_ready_o (hint_ar_ready),
      .hint_ar_i       (hint_ar),
      .hint_r_valid_o  (hint_r_valid),
      .hint_r_ready_i  (hint_r_ready),
      .hint_r_o        (hint_r),
      .pixel_aw_valid_i(1'b0),
      .pixel_aw_ready_o(pixel_aw_ready),
      .pixel_aw_i      ('0),
      .pixel_w_valid_i (1'b0),
      .pixel_w_ready_o (pixel_w_ready),
      .pixel_w_i       ('0),
      .pixel_b_valid_o (pixel_b_valid),
      .pixel_b_ready_i (1'b1),
      .pixel_b_resp_o  (pixel_b_resp),
      .m_axi_awid_o    (),
      .m_axi_awaddr_o  (),
      .m_axi_awlen_o   (),
      .m_axi_awsize_o  (),
      .m_axi_awburst_o (),
      .m_axi_awlock_o  (),
      .m_axi_awcache_o (),
      .m_axi_awprot_o  (),
      .m_axi_awvalid_o (awvalid),
      .m_axi_awready_i (1'b0),
      .m_axi_wdata_o   (),
      .m_axi_wstrb_o   (),
      .m_axi_wlast_o   (),
      .m_axi_wvalid_o  (wvalid),
      .m_axi_wready_i  (1'b0),
      .m_axi_bid_i     ('0),
      .m_axi_bresp_i   ('0),
      .m_axi_bvalid_i  (1'b0),
      .m_axi_bready_o  (bready),
      .m_axi_arid_o    (arid),
      .m_axi_araddr_o  (araddr),
      .m_axi_arlen_o   (arlen),
      .m_axi_arsize_o  (arsize),
      .m_axi_arburst_o (arburst),
      .m_axi_arlock_o  (),
      .m_axi_arcache_o (),
      .m_axi_arprot_o  (),
      .m_axi_arvalid_o (arvalid),
      .m_axi_arready_i (arready),
      .m_axi_rid_i     (rid),
      .m_axi_rdata_i   (rdata),
      .m_axi_rresp_i   (rresp),
      .m_axi_rlast_i   (rlast),
      .m_axi_rvalid_i  (rvalid),
      .m_axi_rready_o  (rready)
  );

  // frame under test
  int unsigned failures = 0;
  int unsigned reports = 0;
  int unsigned cycle = 0;
  int unsigned latency_low = 0;
  int unsigned latency_high = 0;
  int unsigned ready_percent = 100;
  logic [AXI_ADDR_W-1:0] surface_base;
  logic [AXI_DATA_W-1:0] surface[$];
  bit surface_poison[$];
  logic [AXI_ADDR_W-1:0] expected_addr[$];
  int unsigned expected_len[$];
  logic [HINT_W-1:0] expected_hint[NUM_LANES][$];
  int unsigned error_strobes = 0;

  task automatic fail(string message);
    failures++;
    if (reports < ReportLimit) begin
      reports++;
      $error("cycle %0d: %s", cycle, message);
    end
  endtask

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
  end

  // memory: bursts answered in order after a random latency, beats with random gaps
  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    int unsigned           beats;
    int unsigned           due;
  } burst_t;

  burst_t pending[$];
  int unsigned beat_index = 0;
  int unsigned last_due = 0;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      arready <= 1'b0;
      rvalid  <= 1'b0;
    end else begin
      if (arvalid && arready) begin
        burst_t burst;
        if (arid != AXI_ID_HINT || arsize != 3'd5 || arburst != 2'd1) begin
          fail($sformatf("read with id %0d size %0d burst %0d", arid, arsize, arburst));
        end
        if (expected_addr.size() == 0) begin
          fail($sformatf("unexpected read at %h length %0d", araddr, arlen + 1));
        end else begin
          if (araddr != expected_addr[0] || 32'(arlen) + 1 != expected_len[0]) begin
            fail($sformatf(
                 "read at %h length %0d, expected %h length %0d",
                 araddr,
                 arlen + 1,
                 expected_addr[0],
                 expected_len[0]
                 ));
          end
          void'(expected_addr.pop_front());
          void'(expected_len.pop_front());
        end
        burst.addr  = araddr;
        burst.beats = 32'(arlen) + 1;
        burst.due   = cycle + $urandom_range(latency_high, latency_low);
        if (burst.due < last_due) begin
          burst.due = last_due;
        end
        last_due = burst.due;
        pending.push_back(burst);
      end
      arready <= $urandom_range(99, 0) < ArReadyPercent;

      if (!rvalid || rready) begin
        rvalid <= 1'b0;
        if (pending.size() != 0 && pending[0].due <= cycle && $urandom_range(
                99, 0
            ) < RValidPercent) begin
          longint unsigned index;
          index = longint'((pending[0].addr - surface_base) >> 5) + beat_index;
          rvalid <= 1'b1;
          rid    <= AXI_ID_HINT;
          rlast  <= beat_index + 1 == pending[0].beats;
          if (pending[0].addr < surface_base || index >= surface.size()) begin
            fail($sformatf("read of %h outside the surface", pending[0].addr));
            rdata <= '0;
            rresp <= AXI_RESP_OKAY;
          end else begin
            rdata <= surface[index];
            rresp <= surface_poison[index] ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
          end
          if (beat_index + 1 == pending[0].beats) begin
            beat_index = 0;
            void'(pending.pop_front());
          end else begin
            beat_index++;
          end
        end
      end
    end
  end

  // lanes take hints at random, each against its own expected list
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      hint_ready <= '0;
    end else begin
      for (int k = 0; k < NUM_LANES; k++) begin
        if (hint_valid[k] && hint_ready[k]) begin
          if (expected_hint[k].size() == 0) begin
            fail($sformatf("lane %0d: hint %h beyond the frame's rays", k, hint[k]));
          end else begin
            if (hint[k] != expected_hint[k][0]) begin
              fail($sformatf(
                   "lane %0d: hint %h, expected %h (%0d left)",
                   k,
                   hint[k],
                   expected_hint[k][0],
                   expected_hint[k].size()
                   ));
            end
            void'(expected_hint[k].pop_front());
          end
        end
        hint_ready[k] <= $urandom_range(99, 0) < ready_percent;
      end
      if (read_error) begin
        error_strobes <= error_strobes + 1;
      end
    end
  end

  function automatic bit frame_done();
    for (int k = 0; k < NUM_LANES; k++) begin
      if (expected_hint[k].size() != 0) return 0;
    end
    return (expected_addr.size() == 0) && (pending.size() == 0) && idle;
  endfunction

  int fd;
  int frames = 0;

  task automatic run_frame();
    int unsigned
        width,
        height,
        fov,
        gaze_x,
        gaze_y,
        radius1,
        radius2,
        read,
        dilate,
        refresh,
        phase,
        tiles,
        bursts,
        errors;
    logic [AXI_ADDR_W-1:0] base;
    logic [AXI_DATA_W-1:0] words;
    logic [AXI_ADDR_W-1:0] addr;
    int unsigned poison, length, cycles;
    logic [HINT_W-1:0] lane_hint[NUM_LANES];

    if ($fscanf(
            fd,
            "%d %d %d %d %d %d %d %d %d %d %d %h %d %d %d %d %d %d",
            width,
            height,
            fov,
            gaze_x,
            gaze_y,
            radius1,
            radius2,
            read,
            dilate,
            refresh,
            phase,
            base,
            tiles,
            bursts,
            errors,
            ready_percent,
            latency_low,
            latency_high
        ) != 18) begin
      $fatal(1, "frame %0d: unreadable frame line", frames);
    end
    surface.delete();
    surface_poison.delete();
    for (int n = 0; n < width * height; n++) begin
      if ($fscanf(fd, "%h %d", words, poison) != 2) $fatal(1, "frame %0d: short surface", frames);
      surface.push_back(words);
      surface_poison.push_back(poison != 0);
    end
    for (int n = 0; n < bursts; n++) begin
      if ($fscanf(fd, "%h %d", addr, length) != 2) $fatal(1, "frame %0d: short burst list", frames);
      expected_addr.push_back(addr);
      expected_len.push_back(length);
    end
    for (int n = 0; n < 64 * tiles; n++) begin
      if ($fscanf(fd, "%h %h %h %h", lane_hint[0], lane_hint[1], lane_hint[2], lane_hint[3]) != 4)
        $fatal(1, "frame %0d: short hint list", frames);
      for (int k = 0; k < NUM_LANES; k++) expected_hint[k].push_back(lane_hint[k]);
    end

    // the reader is idle between frames, as the job unit waits for it
    while (!idle) @(posedge clk_i);
    @(negedge clk_i);
    cfg                = '0;
    cfg.width_tiles    = TILES_W'(width);
    cfg.height_tiles   = TILES_W'(height);
    cfg.fov_enable     = fov != 0;
    cfg.gaze_x         = GAZE_W'(gaze_x);
    cfg.gaze_y         = GAZE_W'(gaze_y);
    cfg.radius1        = RADIUS_W'(radius1);
    cfg.radius2        = RADIUS_W'(radius2);
    cfg.hint_read      = read != 0;
    cfg.dilate         = DILATE_W'(dilate);
    cfg.refresh        = REFRESH_W'(refresh);
    cfg.phase          = PHASE_W'(phase);
    cfg.prev_hint_base = base;
    surface_base       = base;
    error_strobes      = 0;
    frame_start        = 1'b1;
    @(negedge clk_i);
    frame_start = 1'b0;

    cycles = 0;
    while (!frame_done()) begin
      @(posedge clk_i);
      cycles++;
      if (cycles > FrameCycleLimit) begin
        $fatal(1, "frame %0d: not done after %0d cycles, %0d bursts and %0d hints of lane 0 left",
               frames, cycles, expected_addr.size(), expected_hint[0].size());
      end
    end
    repeat (QuietCycles) begin
      @(posedge clk_i);
      if (hint_valid != '0 || hint_ar_valid) fail("hint or read after the frame's last");
    end
    if (error_strobes != errors) begin
      fail($sformatf(
           "frame %0d: %0d read error strobes, expected %0d", frames, error_strobes, errors));
    end
    $display(
        "frame %0d: %0dx%0d tiles, read %0d, %0d work tiles, %0d bursts, %0d failing, %0d cycles%s",
        frames, width, height, read, tiles, bursts, errors, cycles, tiles == 0 ? "" : $sformatf
        (", %0d per work tile", cycles / tiles));
  endtask

  string cases;
  string word;

  initial begin
    if (!$value$plusargs("cases=%s", cases)) $fatal(1, "no +cases= given");
    fd = $fopen(cases, "r");
    if (fd == 0) $fatal(1, "cannot open %s", cases);
    cfg = '0;
    frame_start = 1'b0;
    rst_ni = 1'b0;
    repeat (4) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni = 1'b1;
    repeat (4) @(posedge clk_i);
    forever begin
      if ($fscanf(fd, "%s", word) != 1) $fatal(1, "cases file ends without its end line");
      if (word == "end") break;
      if (word != "frame") $fatal(1, "unexpected word %s in the cases file", word);
      run_frame();
      frames++;
    end
    if (frames == 0) $fatal(1, "no frame in the cases file");
    if (failures != 0) begin
      $fatal(1, "tb_hint: %0d failures in %0d frames", failures, frames);
    end
    $display("tb_hint: %0d frames PASS", frames);
    $finish;
  end

endmodule
