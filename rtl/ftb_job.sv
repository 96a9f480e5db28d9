`include "ftb_assert.svh"

module ftb_job
  import ftb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // apb4 subordinate
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [APB_ADDR_W-1:0] paddr_i,
    input  logic [APB_DATA_W-1:0] pwdata_i,
    input  logic [           3:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic                  pready_o,
    output logic [APB_DATA_W-1:0] prdata_o,
    output logic                  pslverr_o,

    // frame control
    output frame_cfg_t  cfg_o,
    output logic        frame_start_o,
    input  logic        tile_done_i,
    input  logic        pixel_write_error_i,
    input  logic        mlp_tag_error_i,
    input  logic        slots_idle_i,
    input  logic        marcher_idle_i,
    input  logic        tagmgr_idle_i,
    input  perf_event_t perf_event_i,

    // descriptor reader
    output logic       desc_ar_valid_o,
    input  logic       desc_ar_ready_i,
    output axi_addr_t  desc_ar_o,
    input  logic       desc_r_valid_i,
    output logic       desc_r_ready_o,
    input  axi_rdata_t desc_r_i,

    // scene loader
    output logic       scene_ar_valid_o,
    input  logic       scene_ar_ready_i,
    output axi_addr_t  scene_ar_o,
    input  logic       scene_r_valid_i,
    output logic       scene_r_ready_o,
    input  axi_rdata_t scene_r_i,
    output logic       occ_wr_valid_o,
    output occ_wr_t    occ_wr_o,
    output logic       feat_wr_valid_o,
    output feat_wr_t   feat_wr_o,
    output occ_box_t   occ_box_o,

    output logic irq_o
);

  localparam int unsigned WORD_W = APB_ADDR_W - 2;
  localparam int unsigned NUM_POSE = 12;
  localparam int unsigned NUM_PERF = 22;
  localparam int unsigned NUM_LANE_PERF = 6;
  localparam int unsigned BASE_LO_W = 20;
  localparam int unsigned BASE_HI_W = AXI_ADDR_W - 32;
  localparam int unsigned TILE_COUNT_W = 2 * TILES_W;

  localparam int unsigned LEVEL_RES_RESET[NUM_LEVELS] = '{
      16,
      22,
      30,
      42,
      58,
      80,
      111,
      153,
      212,
      294,
      406,
      561,
      776,
      1072,
      1482,
      2048
  };
  localparam logic [NUM_LEVELS-1:0] LEVEL_DENSE_RESET = 16'h0003;

  // segment policy reset values, open to tuning
  localparam logic [APB_DATA_W-1:0] SEG_TABLE0_RESET = 32'h1357_8882;
  localparam logic [APB_DATA_W-1:0] SEG_TABLE1_RESET = 32'h8642_8318;
  localparam logic [3:0] CONTACT_RESET = 4'd7;
  localparam logic [FIX_W-1:0] POSE_DIAG_RESET = 24'h40_0000;
  localparam logic signed [FIX_W:0] ORIGIN_MIN = -25'sh40_0000;
  localparam logic signed [FIX_W:0] ORIGIN_LIMIT = 25'sh48_0000;

  localparam logic [WORD_W-1:0] W_ID = REG_ID[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] W_CTRL = REG_CTRL[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] W_STATUS = REG_STATUS[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] W_IRQ_STATUS = REG_IRQ_STATUS[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] W_IRQ_ENABLE = REG_IRQ_ENABLE[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] W_SCENE_BASE_LO = REG_SCENE_BASE_LO[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] W_SCENE_BASE_HI = REG_SCENE_BASE_HI[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] W_RGBA_BASE_LO = REG_RGBA_BASE_LO[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] W_RGBA_BASE_HI = REG_RGBA_BASE_HI[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] W_DEPTH_BASE_LO = REG_DEPTH_BASE_LO[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] W_DEPTH_BASE_HI = REG_DEPTH_BASE_HI[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] W_IMG_TILES = REG_IMG_TILES[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] W_PRINCIPAL = REG_PRINCIPAL[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] W_INV_FX = REG_INV_FX[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] W_INV_FY = REG_INV_FY[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] W_POSE_BASE = REG_POSE_BASE[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] W_DT = REG_DT[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] W_SEG_TABLE0 = REG_SEG_TABLE0[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] W_SEG_TABLE1 = REG_SEG_TABLE1[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] W_CONTACT = REG_CONTACT[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] W_T_THRESH = REG_T_THRESH[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] W_DEPTH_SCALE = REG_DEPTH_SCALE[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] W_BG_RG = REG_BG_RG[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] W_BG_B = REG_BG_B[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] W_HASH_K0 = REG_HASH_K0[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] W_LEVEL_BASE = REG_LEVEL_BASE[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] W_PERF_BASE = REG_PERF_CYCLES[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] W_LANE_BASE = REG_PERF_LANE_BASE[APB_ADDR_W-1:2];
  localparam int unsigned LANE_WORDS = PERF_LANE_STRIDE / 4;
  localparam int unsigned LANE_FIELD_W = $clog2(LANE_WORDS);
  localparam logic [WORD_W-1:0] W_DQ_CTRL = REG_DQ_CTRL[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] W_DQ_BASE_LO = REG_DQ_BASE_LO[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] W_DQ_BASE_HI = REG_DQ_BASE_HI[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] W_DQ_SIZE = REG_DQ_SIZE[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] W_DQ_PROD = REG_DQ_PROD[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] W_DQ_CONS = REG_DQ_CONS[APB_ADDR_W-1:2];

  // apb
  logic access;
  logic first_access;
  logic complete;
  logic pready_q;
  logic pslverr_q;
  logic [APB_DATA_W-1:0] prdata_q;
  logic [APB_ADDR_W-1:0] paddr_q;
  logic pwrite_q;
  logic [WORD_W-1:0] word;
  logic addr_listed;
  logic addr_read_only;
  logic addr_ring;
  logic index_error;
  logic access_error;
  logic [APB_DATA_W-1:0] read_word;
  logic [APB_DATA_W-1:0] strobe_mask;
  logic [APB_DATA_W-1:0] write_bits;
  logic [APB_DATA_W-1:0] merged;
  logic write_en;

  // registers
  logic [BASE_LO_W-1:0] scene_lo_q;
  logic [BASE_HI_W-1:0] scene_hi_q;
  logic [BASE_LO_W-1:0] rgba_lo_q;
  logic [BASE_HI_W-1:0] rgba_hi_q;
  logic [BASE_LO_W-1:0] depth_lo_q;
  logic [BASE_HI_W-1:0] depth_hi_q;
  logic [TILES_W-1:0] width_tiles_q;
  logic [TILES_W-1:0] height_tiles_q;
  logic [APB_DATA_W-1:0] principal_q;
  logic [FIX_W-1:0] inv_fx_q;
  logic [FIX_W-1:0] inv_fy_q;
  logic [NUM_POSE-1:0][FIX_W-1:0] pose_q;
  logic [FIX_W-1:0] dt_q;
  logic [1:0][APB_DATA_W-1:0] seg_table_q;
  logic [3:0] contact_q;
  logic [FIX_W-1:0] t_thresh_q;
  logic [DEPTH_W-1:0] depth_scale_q;
  logic [APB_DATA_W-1:0] bg_rg_q;
  logic [15:0] bg_b_q;
  logic [2:0][APB_DATA_W-1:0] hash_k_q;
  level_cfg_t [NUM_LEVELS-1:0] level_q;
  logic [NUM_IRQ-1:0] irq_enable_q;
  logic [NUM_IRQ-1:0] irq_status_q;
  logic [NUM_IRQ-1:0] irq_set;
  logic [NUM_IRQ-1:0] irq_clear;

  // control
  logic start_req_q;
  logic load_req_q;
  logic frame_busy_q;
  logic scene_valid_q;
  logic load_pending_q;
  logic frame_start_q;
  logic origin_bad_q;
  logic [TILE_COUNT_W-1:0] tiles_total_q;
  logic [TILE_COUNT_W-1:0] tiles_left_q;
  logic refuse_busy;
  logic refuse_no_scene;
  logic refuse_origin;
  logic frame_accept;
  logic frame_done;
  logic load_refuse;
  logic load_take;
  logic load_start;
  logic engine_idle;
  logic loading;
  logic loader_done;
  logic loader_error;
  logic origin_bad;
  frame_cfg_t cfg_d;
  frame_cfg_t cfg_q;
  logic [NUM_PERF-1:0][APB_DATA_W-1:0] perf_count;
  logic [NUM_LANES-1:0][NUM_LANE_PERF-1:0][APB_DATA_W-1:0] lane_count;
  logic [WORD_W-1:0] lane_word;
  logic [LANE_FIELD_W-1:0] lane_field;

  // descriptor queue
  logic queue_enable;
  logic queue_running;
  logic queue_halted;
  logic [APB_DATA_W-1:0] queue_base_lo;
  logic [APB_DATA_W-1:0] queue_base_hi;
  logic [DQ_INDEX_W-1:0] queue_size;
  logic [DQ_INDEX_W-1:0] queue_prod;
  logic [DQ_INDEX_W-1:0] queue_cons;
  logic queue_load_wait;
  logic queue_load_start;
  logic [AXI_ADDR_W-1:0] queue_load_base;
  logic queue_frame_start;
  frame_cfg_t queue_cfg;
  logic [TILE_COUNT_W-1:0] queue_tiles;
  logic queue_empty;
  logic queue_read_error;
  logic queue_bad;
  logic queue_no_scene;
  logic refuse_queue;
  logic register_accept;
  logic loader_start;

  // apb, one wait state: decode and read in the first access cycle
  assign access = psel_i && penable_i;
  assign first_access = access && !pready_q;
  assign complete = access && pready_q;
  assign word = paddr_q[APB_ADDR_W-1:2];
  assign lane_word = word - W_LANE_BASE;
  assign lane_field = lane_word[LANE_FIELD_W-1:0];

  // address and direction from the setup cycle, so that the decode starts from flops;
  // they load without reset to also catch a transfer held through reset
  always_ff @(posedge clk_i) begin
    paddr_q  <= paddr_i;
    pwrite_q <= pwrite_i;
  end

  always_comb begin
    addr_listed    = 1'b1;
    addr_read_only = 1'b0;
    addr_ring      = 1'b0;
    read_word      = '0;
    if ((word >= W_POSE_BASE) && (word < W_POSE_BASE + WORD_W'(NUM_POSE))) begin
      for (int i = 0; i < NUM_POSE; i++) begin
        if (word == W_POSE_BASE + WORD_W'(i)) begin
          read_word = APB_DATA_W'(pose_q[i]);
        end
      end
    end else if ((word >= W_LEVEL_BASE) && (word < W_LEVEL_BASE + WORD_W'(NUM_LEVELS))) begin
      read_word[RES_W-1:0] = level_q[LEVEL_W'(word-W_LEVEL_BASE)].res;
      read_word[16]        = level_q[LEVEL_W'(word-W_LEVEL_BASE)].dense;
    end else if ((word >= W_PERF_BASE) && (word < W_PERF_BASE + WORD_W'(NUM_PERF))) begin
      addr_read_only = 1'b1;
      for (int i = 0; i < NUM_PERF; i++) begin
        if (word == W_PERF_BASE + WORD_W'(i)) begin
          read_word = perf_count[i];
        end
      end
    end else if ((word >= W_LANE_BASE) && (word < W_LANE_BASE + WORD_W'(NUM_LANES * LANE_WORDS))
        && (32'(lane_field) < NUM_LANE_PERF)) begin
      addr_read_only = 1'b1;
      for (int k = 0; k < NUM_LANES; k++) begin
        for (int i = 0; i < NUM_LANE_PERF; i++) begin
          if (lane_word == WORD_W'(k * LANE_WORDS + i)) begin
            read_word = lane_count[k][i];
          end
        end
      end
    end else if ((word >= W_HASH_K0) && (word < W_HASH_K0 + WORD_W'(3))) begin
      for (int i = 0; i < 3; i++) begin
        if (word == W_HASH_K0 + WORD_W'(i)) begin
          read_word = hash_k_q[i];
        end
      end
    end else begin
      case (word)
        W_ID: begin
          addr_read_only = 1'b1;
          read_word      = FTB_ID_VALUE;
        end
        W_CTRL:          read_word = '0;
        W_STATUS: begin
          addr_read_only                  = 1'b1;
          read_word[STATUS_FRAME_BUSY]    = frame_busy_q;
          read_word[STATUS_SCENE_LOADING] = loading;
          read_word[STATUS_SCENE_VALID]   = scene_valid_q;
          read_word[STATUS_ENGINE_IDLE]   = engine_idle;
          read_word[STATUS_LOAD_PENDING]  = load_pending_q || queue_load_wait;
          read_word[STATUS_QUEUE_RUNNING] = queue_running;
          read_word[STATUS_QUEUE_HALTED]  = queue_halted;
        end
        W_IRQ_STATUS:    read_word = APB_DATA_W'(irq_status_q);
        W_IRQ_ENABLE:    read_word = APB_DATA_W'(irq_enable_q);
        W_SCENE_BASE_LO: read_word = {scene_lo_q, 12'h000};
        W_SCENE_BASE_HI: read_word = APB_DATA_W'(scene_hi_q);
        W_RGBA_BASE_LO:  read_word = {rgba_lo_q, 12'h000};
        W_RGBA_BASE_HI:  read_word = APB_DATA_W'(rgba_hi_q);
        W_DEPTH_BASE_LO: read_word = {depth_lo_q, 12'h000};
        W_DEPTH_BASE_HI: read_word = APB_DATA_W'(depth_hi_q);
        W_IMG_TILES:     read_word = APB_DATA_W'({height_tiles_q, width_tiles_q});
        W_PRINCIPAL:     read_word = principal_q;
        W_INV_FX:        read_word = APB_DATA_W'(inv_fx_q);
        W_INV_FY:        read_word = APB_DATA_W'(inv_fy_q);
        W_DT:            read_word = APB_DATA_W'(dt_q);
        W_SEG_TABLE0:    read_word = seg_table_q[0];
        W_SEG_TABLE1:    read_word = seg_table_q[1];
        W_CONTACT:       read_word = APB_DATA_W'(contact_q);
        W_T_THRESH:      read_word = APB_DATA_W'(t_thresh_q);
        W_DEPTH_SCALE:   read_word = APB_DATA_W'(depth_scale_q);
        W_BG_RG:         read_word = bg_rg_q;
        W_BG_B:          read_word = APB_DATA_W'(bg_b_q);
        W_DQ_CTRL:       read_word = APB_DATA_W'(queue_enable);
        W_DQ_BASE_LO: begin
          addr_ring = 1'b1;
          read_word = queue_base_lo;
        end
        W_DQ_BASE_HI: begin
          addr_ring = 1'b1;
          read_word = queue_base_hi;
        end
        W_DQ_SIZE: begin
          addr_ring = 1'b1;
          read_word = APB_DATA_W'(queue_size);
        end
        W_DQ_PROD:       read_word = APB_DATA_W'(queue_prod);
        W_DQ_CONS: begin
          addr_ring = 1'b1;
          read_word = APB_DATA_W'(queue_cons);
        end
        default:         addr_listed = 1'b0;
      endcase
    end
  end

  // ring indices stay within DQ_SIZE, checked on the write data of the first access cycle
  assign index_error = pstrb_i[0] && ((((word == W_DQ_PROD) || (word == W_DQ_CONS))
      && (pwdata_i[DQ_INDEX_W-1:0] > queue_size)) || ((word == W_DQ_SIZE)
      && ((pwdata_i[DQ_INDEX_W-1:0] < queue_prod) || (pwdata_i[DQ_INDEX_W-1:0] < queue_cons))));

  // the ring registers are locked while the queue runs or a frame is busy
  assign access_error = !addr_listed || (paddr_q[1:0] != 2'b00) || (pwrite_q && addr_read_only)
      || (pwrite_q && addr_ring && (queue_running || frame_busy_q)) || (pwrite_q && index_error);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else begin
      pready_q <= first_access;
      if (first_access) begin
        pslverr_q <= access_error;
        prdata_q  <= access_error ? '0 : read_word;
      end
    end
  end

  assign pready_o  = pready_q;
  assign pslverr_o = pready_q && pslverr_q;
  assign prdata_o  = prdata_q;

  // the write lands in the completing cycle, merged over the word read in the first
  for (genvar b = 0; b < 4; b++) begin : g_strobe
    assign strobe_mask[8*b+:8] = {8{pstrb_i[b]}};
  end
  assign write_bits = pwdata_i & strobe_mask;
  assign merged = (prdata_q & ~strobe_mask) | write_bits;
  assign write_en = complete && pwrite_q && !pslverr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scene_lo_q     <= '0;
      scene_hi_q     <= '0;
      rgba_lo_q      <= '0;
      rgba_hi_q      <= '0;
      depth_lo_q     <= '0;
      depth_hi_q     <= '0;
      width_tiles_q  <= TILES_W'(1);
      height_tiles_q <= TILES_W'(1);
      principal_q    <= '0;
      inv_fx_q       <= '0;
      inv_fy_q       <= '0;
      for (int i = 0; i < NUM_POSE; i++) begin
        pose_q[i] <= (i % 5 == 0 && i < 11) ? POSE_DIAG_RESET : '0;
      end
      dt_q           <= 24'h00_0800;
      seg_table_q[0] <= SEG_TABLE0_RESET;
      seg_table_q[1] <= SEG_TABLE1_RESET;
      contact_q      <= CONTACT_RESET;
      t_thresh_q     <= 24'h00_0347;
      depth_scale_q  <= 16'h0800;
      bg_rg_q        <= '0;
      bg_b_q         <= '0;
      hash_k_q[0]    <= 32'h0000_0001;
      hash_k_q[1]    <= 32'h9E37_79B1;
      hash_k_q[2]    <= 32'h3002_5795;
      for (int l = 0; l < NUM_LEVELS; l++) begin
        level_q[l].res   <= RES_W'(LEVEL_RES_RESET[l]);
        level_q[l].dense <= LEVEL_DENSE_RESET[l];
      end
      irq_enable_q <= '0;
    end else if (write_en) begin
      if ((word >= W_POSE_BASE) && (word < W_POSE_BASE + WORD_W'(NUM_POSE))) begin
        pose_q[4'(word-W_POSE_BASE)] <= merged[FIX_W-1:0];
      end
      if ((word >= W_LEVEL_BASE) && (word < W_LEVEL_BASE + WORD_W'(NUM_LEVELS))) begin
        level_q[LEVEL_W'(word-W_LEVEL_BASE)].res   <= merged[RES_W-1:0];
        level_q[LEVEL_W'(word-W_LEVEL_BASE)].dense <= merged[16];
      end
      if ((word >= W_HASH_K0) && (word < W_HASH_K0 + WORD_W'(3))) begin
        hash_k_q[2'(word-W_HASH_K0)] <= merged;
      end
      case (word)
        W_IRQ_ENABLE: irq_enable_q <= merged[NUM_IRQ-1:0];
        W_SCENE_BASE_LO: scene_lo_q <= merged[31:12];
        W_SCENE_BASE_HI: scene_hi_q <= merged[BASE_HI_W-1:0];
        W_RGBA_BASE_LO: rgba_lo_q <= merged[31:12];
        W_RGBA_BASE_HI: rgba_hi_q <= merged[BASE_HI_W-1:0];
        W_DEPTH_BASE_LO: depth_lo_q <= merged[31:12];
        W_DEPTH_BASE_HI: depth_hi_q <= merged[BASE_HI_W-1:0];
        W_IMG_TILES: begin
          width_tiles_q  <= merged[TILES_W-1:0];
          height_tiles_q <= merged[2*TILES_W-1:TILES_W];
        end
        W_PRINCIPAL: principal_q <= merged;
        W_INV_FX: inv_fx_q <= merged[FIX_W-1:0];
        W_INV_FY: inv_fy_q <= merged[FIX_W-1:0];
        W_DT: dt_q <= merged[FIX_W-1:0];
        W_SEG_TABLE0: seg_table_q[0] <= merged;
        W_SEG_TABLE1: seg_table_q[1] <= merged;
        W_CONTACT: contact_q <= merged[3:0];
        W_T_THRESH: t_thresh_q <= merged[FIX_W-1:0];
        W_DEPTH_SCALE: depth_scale_q <= merged[DEPTH_W-1:0];
        W_BG_RG: bg_rg_q <= merged;
        W_BG_B: bg_b_q <= merged[15:0];
        default: ;
      endcase
    end
  end

  // control requests are evaluated in the cycle after the write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_req_q <= 1'b0;
      load_req_q  <= 1'b0;
    end else begin
      start_req_q <= write_en && (word == W_CTRL) && write_bits[CTRL_FRAME_START];
      load_req_q  <= write_en && (word == W_CTRL) && write_bits[CTRL_SCENE_LOAD];
    end
  end

  // precomputed from the registers, which settle two cycles before a request
  always_comb begin
    origin_bad = 1'b0;
    for (int i = 0; i < 3; i++) begin
      if (($signed(
              {pose_q[4*i+3][FIX_W-1], pose_q[4*i+3]}
          ) < ORIGIN_MIN) || ($signed(
              {pose_q[4*i+3][FIX_W-1], pose_q[4*i+3]}
          ) >= ORIGIN_LIMIT)) begin
        origin_bad = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      origin_bad_q  <= 1'b0;
      tiles_total_q <= TILE_COUNT_W'(1);
    end else begin
      origin_bad_q  <= origin_bad;
      tiles_total_q <= width_tiles_q * height_tiles_q;
    end
  end

  // frame start, checks in order, the queue's own check first
  assign refuse_queue = (start_req_q || load_req_q) && queue_enable;
  assign refuse_busy = start_req_q && !queue_enable && frame_busy_q;
  assign refuse_no_scene = start_req_q && !queue_enable && !frame_busy_q
      && (!scene_valid_q || loading || load_pending_q);
  assign refuse_origin   = start_req_q && !queue_enable && !frame_busy_q && scene_valid_q
      && !loading && !load_pending_q && origin_bad_q;
  assign register_accept = start_req_q && !queue_enable && !refuse_busy && !refuse_no_scene
      && !refuse_origin;
  assign frame_accept = register_accept || queue_frame_start;
  assign frame_done = frame_busy_q && (tiles_left_q == '0);

  // scene load, taken after a frame start of the same write
  assign engine_idle = !frame_busy_q && !loading && slots_idle_i && marcher_idle_i && tagmgr_idle_i;
  assign load_refuse = load_req_q && !queue_enable && (frame_busy_q || register_accept);
  assign load_take = load_req_q && !queue_enable && !load_refuse && !loading && !load_pending_q;
  assign load_start = load_pending_q && engine_idle;
  assign loader_start = load_start || queue_load_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_busy_q   <= 1'b0;
      frame_start_q  <= 1'b0;
      tiles_left_q   <= '0;
      scene_valid_q  <= 1'b0;
      load_pending_q <= 1'b0;
    end else begin
      frame_start_q <= frame_accept;
      if (frame_accept) begin
        frame_busy_q <= 1'b1;
        tiles_left_q <= queue_frame_start ? queue_tiles : tiles_total_q;
      end else if (frame_done) begin
        frame_busy_q <= 1'b0;
      end else if (frame_busy_q && tile_done_i) begin
        tiles_left_q <= tiles_left_q - 1'b1;
      end

      if (load_take) begin
        load_pending_q <= 1'b1;
      end else if (load_start) begin
        load_pending_q <= 1'b0;
      end

      if (load_take || loader_start) begin
        scene_valid_q <= 1'b0;
      end else if (loader_done && !loader_error) begin
        scene_valid_q <= 1'b1;
      end
    end
  end

  // shadow copies
  always_comb begin
    cfg_d.width_tiles  = width_tiles_q;
    cfg_d.height_tiles = height_tiles_q;
    cfg_d.cx           = principal_q[15:0];
    cfg_d.cy           = principal_q[31:16];
    cfg_d.inv_fx       = inv_fx_q;
    cfg_d.inv_fy       = inv_fy_q;
    for (int i = 0; i < 3; i++) begin
      for (int j = 0; j < 3; j++) begin
        cfg_d.rot[i][j] = pose_q[4*i+j];
      end
      cfg_d.trans[i]  = pose_q[4*i+3];
      cfg_d.hash_k[i] = hash_k_q[i][HASH_W-1:0];
    end
    cfg_d.dt          = dt_q;
    cfg_d.seg_table   = seg_table_q;
    cfg_d.contact     = contact_q;
    cfg_d.t_thresh    = t_thresh_q;
    cfg_d.depth_scale = depth_scale_q;
    cfg_d.bg[0]       = bg_rg_q[15:0];
    cfg_d.bg[1]       = bg_rg_q[31:16];
    cfg_d.bg[2]       = bg_b_q;
    cfg_d.level       = level_q;
    cfg_d.rgba_base   = {rgba_hi_q, rgba_lo_q, 12'h000};
    cfg_d.depth_base  = {depth_hi_q, depth_lo_q, 12'h000};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
    end else if (frame_accept) begin
      cfg_q <= queue_frame_start ? queue_cfg : cfg_d;
    end
  end

  assign cfg_o         = cfg_q;
  assign frame_start_o = frame_start_q;

  // interrupts, an event wins over a clearing write
  always_comb begin
    irq_set                     = '0;
    irq_set[IRQ_FRAME_DONE]     = frame_done;
    irq_set[IRQ_SCENE_DONE]     = loader_done;
    irq_set[IRQ_ERR_MLP_TAG]    = mlp_tag_error_i;
    irq_set[IRQ_ERR_AXI_READ]   = loader_done && loader_error;
    irq_set[IRQ_ERR_AXI_WRITE]  = pixel_write_error_i;
    irq_set[IRQ_ERR_NO_SCENE]   = refuse_no_scene || queue_no_scene;
    irq_set[IRQ_ERR_ORIGIN]     = refuse_origin;
    irq_set[IRQ_ERR_LOAD_BUSY]  = load_refuse;
    irq_set[IRQ_ERR_START_BUSY] = refuse_busy;
    irq_set[IRQ_QUEUE_EMPTY]    = queue_empty;
    irq_set[IRQ_ERR_DESC_READ]  = queue_read_error;
    irq_set[IRQ_ERR_DESC_BAD]   = queue_bad;
    irq_set[IRQ_ERR_QUEUE_BUSY] = refuse_queue;
  end

  assign irq_clear = (write_en && (word == W_IRQ_STATUS)) ? write_bits[NUM_IRQ-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
    end
  end

  assign irq_o = |(irq_status_q & irq_enable_q);

  ftb_job_perf u_perf (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (frame_accept),
      .busy_i      (frame_busy_q),
      .event_i     (perf_event_i),
      .count_o     (perf_count),
      .lane_count_o(lane_count)
  );

  ftb_job_loader u_loader (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (loader_start),
      .base_i         (queue_load_start ? queue_load_base : {scene_hi_q, scene_lo_q, 12'h000}),
      .busy_o         (loading),
      .done_o         (loader_done),
      .error_o        (loader_error),
      .ar_valid_o     (scene_ar_valid_o),
      .ar_ready_i     (scene_ar_ready_i),
      .ar_o           (scene_ar_o),
      .r_valid_i      (scene_r_valid_i),
      .r_ready_o      (scene_r_ready_o),
      .r_i            (scene_r_i),
      .occ_wr_valid_o (occ_wr_valid_o),
      .occ_wr_o       (occ_wr_o),
      .feat_wr_valid_o(feat_wr_valid_o),
      .feat_wr_o      (feat_wr_o),
      .occ_box_o      (occ_box_o)
  );

  ftb_job_queue u_queue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ctrl_write_i   (write_en && (word == W_DQ_CTRL)),
      .base_lo_write_i(write_en && (word == W_DQ_BASE_LO)),
      .base_hi_write_i(write_en && (word == W_DQ_BASE_HI)),
      .size_write_i   (write_en && (word == W_DQ_SIZE)),
      .prod_write_i   (write_en && (word == W_DQ_PROD)),
      .cons_write_i   (write_en && (word == W_DQ_CONS)),
      .write_data_i   (merged),
      .enable_o       (queue_enable),
      .running_o      (queue_running),
      .halted_o       (queue_halted),
      .base_lo_o      (queue_base_lo),
      .base_hi_o      (queue_base_hi),
      .size_o         (queue_size),
      .prod_o         (queue_prod),
      .cons_o         (queue_cons),
      .frame_busy_i   (frame_busy_q),
      .frame_done_i   (frame_done),
      .engine_idle_i  (engine_idle),
      .loading_i      (loading),
      .load_pending_i (load_pending_q),
      .scene_valid_i  (scene_valid_q),
      .loader_done_i  (loader_done),
      .loader_error_i (loader_error),
      .load_wait_o    (queue_load_wait),
      .load_start_o   (queue_load_start),
      .load_base_o    (queue_load_base),
      .frame_start_o  (queue_frame_start),
      .cfg_o          (queue_cfg),
      .tiles_o        (queue_tiles),
      .empty_o        (queue_empty),
      .read_error_o   (queue_read_error),
      .bad_o          (queue_bad),
      .no_scene_o     (queue_no_scene),
      .ar_valid_o     (desc_ar_valid_o),
      .ar_ready_i     (desc_ar_ready_i),
      .ar_o           (desc_ar_o),
      .r_valid_i      (desc_r_valid_i),
      .r_ready_o      (desc_r_ready_o),
      .r_i            (desc_r_i)
  );

  logic unused_inputs;
  assign unused_inputs = ^pprot_i;

  `FTB_ASSERT(frame_start_pulse, frame_start_o |=> !frame_start_o)
  `FTB_ASSERT(cfg_stable_in_frame, frame_busy_q && !frame_start_o |-> $stable(cfg_o))
  `FTB_ASSERT(tile_done_in_frame, tile_done_i |-> frame_busy_q && (tiles_left_q != '0))
  `FTB_ASSERT(no_scene_writes_in_frame, occ_wr_valid_o || feat_wr_valid_o |-> !frame_busy_q)
  `FTB_ASSERT(load_and_frame_exclusive, !(loading && frame_busy_q))
  `FTB_ASSERT(pending_not_loading, !(loading && load_pending_q))
  `FTB_ASSERT(one_refusal, $onehot0({refuse_queue && start_req_q, refuse_busy, refuse_no_scene,
                                     refuse_origin, register_accept}))
  `FTB_ASSERT(one_load_source, !(load_start && queue_load_start))
  `FTB_ASSERT(apb_stable_access, first_access |=> psel_i && penable_i && $stable
                                 ({pwrite_i, paddr_i, pwdata_i, pstrb_i}))
  `FTB_ASSERT(apb_setup_captured, first_access |-> (paddr_q == paddr_i) && (pwrite_q == pwrite_i))
  `FTB_ASSERT_KNOWN(pready_known, pready_o)
  `FTB_ASSERT_KNOWN(irq_known, irq_o)
  `FTB_COVER(frame_refused_busy, refuse_busy)
  `FTB_COVER(load_held_pending, load_pending_q && !engine_idle)

endmodule
