package ftb_pkg;

  // sizes
  parameter int unsigned NUM_SLOTS = 1024;
  parameter int unsigned NUM_LANES = 4;
  parameter int unsigned NUM_CTX = 8;
  parameter int unsigned NUM_BINS = 64;
  parameter int unsigned BIN_DEPTH = 32;
  parameter int unsigned SEG_MAX = 8;
  parameter int unsigned NUM_LEVELS = 16;
  parameter int unsigned BANK_ENTRIES = 2048;
  parameter int unsigned NUM_BANKS = 8;
  parameter int unsigned AGE_LIMIT = 512;
  parameter int unsigned MLP_MAX_OUT = 256;
  parameter int unsigned MLP_QUIET_CYCLES = 256;
  parameter int unsigned NUM_FEATURES = 2 * NUM_LEVELS;
  parameter int unsigned TILE_DIM = 16;
  parameter int unsigned TILE_PIXELS = TILE_DIM * TILE_DIM;

  // widths
  parameter int unsigned SLOT_W = $clog2(NUM_SLOTS);
  parameter int unsigned LANE_W = $clog2(NUM_LANES);
  parameter int unsigned IDX_W = $clog2(SEG_MAX);
  parameter int unsigned CNT_W = $clog2(SEG_MAX + 1);
  parameter int unsigned TAG_W = SLOT_W + IDX_W;
  parameter int unsigned CTX_W = $clog2(NUM_CTX);
  parameter int unsigned PIX_W = $clog2(TILE_PIXELS);
  parameter int unsigned LEVEL_W = $clog2(NUM_LEVELS);
  parameter int unsigned BANK_ADDR_W = $clog2(BANK_ENTRIES);
  parameter int unsigned FIX_W = 24;
  parameter int unsigned INV_W = 30;
  parameter int unsigned RES_W = 12;
  parameter int unsigned TILES_W = 8;
  parameter int unsigned FP16_W = 16;
  parameter int unsigned DEPTH_W = 16;
  parameter int unsigned HASH_W = 12;
  parameter int unsigned SEG_TABLE_ENTRIES = 16;
  parameter int unsigned SEG_BANDS = 4;
  parameter int unsigned SEG_SINCE_MAX = 3;
  parameter int unsigned BOX_W = 4;
  parameter int unsigned SQUASH_CNT_W = $clog2(SEG_MAX + 3);

  // foveation: regions of 4x4 tiles, each traced at one ray per r x r pixels
  parameter int unsigned REGION_TILES = 4;
  parameter int unsigned GAZE_W = 16;
  parameter int unsigned RADIUS_W = 16;
  parameter int unsigned RATE_MAX = 4;

  // hints from the previous frame: a front t per pixel, a 32-byte beat of 4x4 block hints per tile
  parameter int unsigned HINT_W = 14;
  parameter int unsigned HINT_T_LSB = 10;
  parameter int unsigned HINT_BLOCK_DIM = 4;
  parameter int unsigned HINT_TILE_BLOCKS = TILE_DIM / HINT_BLOCK_DIM;
  parameter int unsigned HINT_TILE_BYTES = 32;
  parameter int unsigned DILATE_W = 3;
  parameter int unsigned DILATE_MAX = 4;
  parameter int unsigned REFRESH_W = 3;
  parameter int unsigned PHASE_W = 7;
  parameter int unsigned FLOOR_W = 22;
  parameter int unsigned SKIP_W = FIX_W + LANE_W + 1;

  // proposal pass
  parameter int unsigned PROP_P_W = 2;
  parameter int unsigned PROP_P_MAX = 3;
  parameter int unsigned WMIN_W = 16;
  parameter int unsigned WMIN_SHIFT = 7;
  parameter int unsigned PROP_COUNT_W = 3;

  // buses
  parameter int unsigned APB_ADDR_W = 12;
  parameter int unsigned APB_DATA_W = 32;
  parameter int unsigned AXI_ADDR_W = 40;
  parameter int unsigned AXI_DATA_W = 256;
  parameter int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  parameter int unsigned AXI_ID_W = 4;
  parameter int unsigned AXI_LEN_W = 8;
  parameter int unsigned AXI_MAX_READS = 16;
  parameter int unsigned AXI_MAX_WRITES = 8;
  parameter int unsigned MLP_FEAT_W = NUM_FEATURES * FP16_W;
  parameter int unsigned MLP_RSP_W = 4 * FP16_W;

  // axi ids, one per client
  parameter logic [AXI_ID_W-1:0] AXI_ID_DESC = 4'd0;
  parameter logic [AXI_ID_W-1:0] AXI_ID_SCENE = 4'd1;
  parameter logic [AXI_ID_W-1:0] AXI_ID_PIXEL = 4'd2;
  parameter logic [AXI_ID_W-1:0] AXI_ID_HINT = 4'd3;

  // scene image, byte offsets from the scene base
  parameter logic [AXI_ADDR_W-1:0] SCENE_COARSE_OFFSET = 40'h0_0000;
  parameter logic [AXI_ADDR_W-1:0] SCENE_FINE_OFFSET = 40'h0_1000;
  parameter logic [AXI_ADDR_W-1:0] SCENE_FEAT_OFFSET = 40'h1_0000;
  parameter int unsigned SCENE_COARSE_BEATS = 16;
  parameter int unsigned SCENE_FINE_BEATS = 1024;
  parameter int unsigned SCENE_FEAT_BEATS = NUM_LEVELS * BANK_ENTRIES;
  parameter int unsigned SCENE_BURST_BEATS = 16;
  parameter int unsigned OCC_ADDR_W = 10;
  parameter int unsigned COARSE_DIM = 16;
  parameter int unsigned FINE_DIM = 64;
  parameter int unsigned BRICK_DIM = 4;
  parameter int unsigned NUM_BRICKS = 64;
  parameter int unsigned BRICK_W = $clog2(NUM_BRICKS);

  // frame descriptors: one 256-byte image of the register window per frame
  parameter int unsigned DESC_BYTES = 256;
  parameter int unsigned DESC_BEATS = DESC_BYTES / (AXI_DATA_W / 8);
  parameter int unsigned DESC_WORDS = DESC_BYTES / 4;
  parameter int unsigned DQ_INDEX_W = 8;
  parameter int unsigned DESC_FLAG_SCENE_LOAD = 1;
  parameter int unsigned DESC_FLAG_LATE_GAZE = 2;

  // output surfaces
  parameter int unsigned RGBA_TILE_BYTES = 2048;
  parameter int unsigned DEPTH_TILE_BYTES = 512;
  parameter int unsigned RGBA_TILE_BEATS = 64;
  parameter int unsigned DEPTH_TILE_BEATS = 16;

  // fixed-point constants
  parameter logic [FIX_W-1:0] ONE_Q1_23 = 24'h80_0000;
  parameter logic [FIX_W-1:0] ONE_Q5_19 = 24'h08_0000;

  // register offsets
  parameter logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  parameter logic [APB_ADDR_W-1:0] REG_CTRL = 12'h004;
  parameter logic [APB_ADDR_W-1:0] REG_STATUS = 12'h008;
  parameter logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h00C;
  parameter logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h010;
  parameter logic [APB_ADDR_W-1:0] REG_HINT_CTRL = 12'h014;
  parameter logic [APB_ADDR_W-1:0] REG_MARGIN = 12'h018;
  parameter logic [APB_ADDR_W-1:0] REG_ALPHA_FLOOR = 12'h01C;
  parameter logic [APB_ADDR_W-1:0] REG_SCENE_BASE_LO = 12'h020;
  parameter logic [APB_ADDR_W-1:0] REG_SCENE_BASE_HI = 12'h024;
  parameter logic [APB_ADDR_W-1:0] REG_RGBA_BASE_LO = 12'h028;
  parameter logic [APB_ADDR_W-1:0] REG_RGBA_BASE_HI = 12'h02C;
  parameter logic [APB_ADDR_W-1:0] REG_DEPTH_BASE_LO = 12'h030;
  parameter logic [APB_ADDR_W-1:0] REG_DEPTH_BASE_HI = 12'h034;
  parameter logic [APB_ADDR_W-1:0] REG_HINT_BASE_LO = 12'h038;
  parameter logic [APB_ADDR_W-1:0] REG_HINT_BASE_HI = 12'h03C;
  parameter logic [APB_ADDR_W-1:0] REG_IMG_TILES = 12'h040;
  parameter logic [APB_ADDR_W-1:0] REG_PRINCIPAL = 12'h044;
  parameter logic [APB_ADDR_W-1:0] REG_INV_FX = 12'h048;
  parameter logic [APB_ADDR_W-1:0] REG_INV_FY = 12'h04C;
  parameter logic [APB_ADDR_W-1:0] REG_POSE_BASE = 12'h050;
  parameter logic [APB_ADDR_W-1:0] REG_DT = 12'h080;
  parameter logic [APB_ADDR_W-1:0] REG_SEG_TABLE0 = 12'h084;
  parameter logic [APB_ADDR_W-1:0] REG_T_THRESH = 12'h088;
  parameter logic [APB_ADDR_W-1:0] REG_DEPTH_SCALE = 12'h08C;
  parameter logic [APB_ADDR_W-1:0] REG_BG_RG = 12'h090;
  parameter logic [APB_ADDR_W-1:0] REG_BG_B = 12'h094;
  parameter logic [APB_ADDR_W-1:0] REG_SEG_TABLE1 = 12'h098;
  parameter logic [APB_ADDR_W-1:0] REG_CONTACT = 12'h09C;
  parameter logic [APB_ADDR_W-1:0] REG_HASH_K0 = 12'h0A0;
  parameter logic [APB_ADDR_W-1:0] REG_HASH_K1 = 12'h0A4;
  parameter logic [APB_ADDR_W-1:0] REG_HASH_K2 = 12'h0A8;
  parameter logic [APB_ADDR_W-1:0] REG_PREV_HINT_BASE_LO = 12'h0AC;
  parameter logic [APB_ADDR_W-1:0] REG_FOV_CTRL = 12'h0B0;
  parameter logic [APB_ADDR_W-1:0] REG_FOV_GAZE = 12'h0B4;
  parameter logic [APB_ADDR_W-1:0] REG_FOV_RADII = 12'h0B8;
  parameter logic [APB_ADDR_W-1:0] REG_PREV_HINT_BASE_HI = 12'h0BC;
  parameter logic [APB_ADDR_W-1:0] REG_LEVEL_BASE = 12'h0C0;
  parameter logic [APB_ADDR_W-1:0] REG_PERF_CYCLES = 12'h100;
  parameter logic [APB_ADDR_W-1:0] REG_PERF_RAYS = 12'h104;
  parameter logic [APB_ADDR_W-1:0] REG_PERF_EMITTED = 12'h108;
  parameter logic [APB_ADDR_W-1:0] REG_PERF_ISSUED = 12'h10C;
  parameter logic [APB_ADDR_W-1:0] REG_PERF_COMPOSITED = 12'h110;
  parameter logic [APB_ADDR_W-1:0] REG_PERF_SQUASHED = 12'h114;
  parameter logic [APB_ADDR_W-1:0] REG_PERF_ENC_ISSUE = 12'h118;
  parameter logic [APB_ADDR_W-1:0] REG_PERF_ENC_WINDOW = 12'h11C;
  parameter logic [APB_ADDR_W-1:0] REG_PERF_MLP_STALL = 12'h120;
  parameter logic [APB_ADDR_W-1:0] REG_PERF_SEGMENTS = 12'h124;
  parameter logic [APB_ADDR_W-1:0] REG_PERF_SLOT_CYCLES = 12'h128;
  parameter logic [APB_ADDR_W-1:0] REG_PERF_SLOTS_PEAK = 12'h12C;
  parameter logic [APB_ADDR_W-1:0] REG_PERF_BINS_FULL = 12'h130;
  parameter logic [APB_ADDR_W-1:0] REG_PERF_BINS_AGED = 12'h134;
  parameter logic [APB_ADDR_W-1:0] REG_PERF_BIN_PEAK = 12'h138;
  parameter logic [APB_ADDR_W-1:0] REG_PERF_TERMINATED = 12'h13C;
  parameter logic [APB_ADDR_W-1:0] REG_PERF_TERM_LAST = 12'h140;
  parameter logic [APB_ADDR_W-1:0] REG_PERF_ENC_KILL = 12'h144;
  parameter logic [APB_ADDR_W-1:0] REG_PERF_ENC_HELD = 12'h148;
  parameter logic [APB_ADDR_W-1:0] REG_PERF_ENC_GAP = 12'h14C;
  parameter logic [APB_ADDR_W-1:0] REG_PERF_ENC_OPEN = 12'h150;
  parameter logic [APB_ADDR_W-1:0] REG_PERF_ENC_EMPTY = 12'h154;
  parameter logic [APB_ADDR_W-1:0] REG_PERF_TILES = 12'h158;
  parameter logic [APB_ADDR_W-1:0] REG_PERF_BINS_EARLY = 12'h15C;
  parameter logic [APB_ADDR_W-1:0] REG_PERF_HINTED = 12'h160;
  parameter logic [APB_ADDR_W-1:0] REG_PERF_HINT_SKIPPED = 12'h164;
  parameter logic [APB_ADDR_W-1:0] REG_PERF_PROPOSAL = 12'h168;
  parameter logic [APB_ADDR_W-1:0] REG_PERF_MAIN = 12'h16C;
  parameter int unsigned NUM_PERF = 28;
  parameter logic [APB_ADDR_W-1:0] REG_PERF_LANE_BASE = 12'h200;
  parameter int unsigned PERF_LANE_STRIDE = 32;
  parameter int unsigned PERF_LANE_ISSUE = 0;
  parameter int unsigned PERF_LANE_CREDIT = 4;
  parameter int unsigned PERF_LANE_NO_ELIGIBLE = 8;
  parameter int unsigned PERF_LANE_NO_THREAD = 12;
  parameter int unsigned PERF_LANE_POINTS = 16;
  parameter int unsigned PERF_LANE_SKIPS = 20;
  parameter int unsigned NUM_LANE_PERF = 6;
  parameter logic [APB_ADDR_W-1:0] REG_DQ_CTRL = 12'h180;
  parameter logic [APB_ADDR_W-1:0] REG_DQ_BASE_LO = 12'h184;
  parameter logic [APB_ADDR_W-1:0] REG_DQ_BASE_HI = 12'h188;
  parameter logic [APB_ADDR_W-1:0] REG_DQ_SIZE = 12'h18C;
  parameter logic [APB_ADDR_W-1:0] REG_DQ_PROD = 12'h190;
  parameter logic [APB_ADDR_W-1:0] REG_DQ_CONS = 12'h194;
  parameter logic [APB_ADDR_W-1:0] REG_HINT_STATUS = 12'h198;

  parameter logic [APB_DATA_W-1:0] FTB_ID_VALUE = 32'h4654_4205;

  // control and status bits
  typedef enum int unsigned {
    CTRL_FRAME_START = 0,
    CTRL_SCENE_LOAD  = 1
  } ctrl_bit_e;

  typedef enum int unsigned {
    STATUS_FRAME_BUSY    = 0,
    STATUS_SCENE_LOADING = 1,
    STATUS_SCENE_VALID   = 2,
    STATUS_ENGINE_IDLE   = 3,
    STATUS_LOAD_PENDING  = 4,
    STATUS_QUEUE_RUNNING = 5,
    STATUS_QUEUE_HALTED  = 6
  } status_bit_e;

  typedef enum int unsigned {
    IRQ_FRAME_DONE       = 0,
    IRQ_SCENE_DONE       = 1,
    IRQ_ERR_MLP_TAG      = 2,
    IRQ_ERR_AXI_READ     = 3,
    IRQ_ERR_AXI_WRITE    = 4,
    IRQ_ERR_NO_SCENE     = 5,
    IRQ_ERR_ORIGIN       = 6,
    IRQ_ERR_LOAD_BUSY    = 7,
    IRQ_ERR_START_BUSY   = 8,
    IRQ_QUEUE_EMPTY      = 9,
    IRQ_ERR_DESC_READ    = 10,
    IRQ_ERR_DESC_BAD     = 11,
    IRQ_ERR_QUEUE_BUSY   = 12,
    IRQ_ERR_SCALE        = 13,
    IRQ_ERR_HINT_OVERLAP = 14,
    IRQ_ERR_HINT_READ    = 15
  } irq_bit_e;

  parameter int unsigned NUM_IRQ = 16;

  typedef enum int unsigned {
    DQ_CTRL_ENABLE = 0,
    DQ_CTRL_FORMAT = 1
  } dq_ctrl_bit_e;

  // DQ_CTRL.FORMAT, bits 3:1, read as version 4 from 4 to 7
  parameter int unsigned DQ_FORMAT_W = 3;
  typedef enum logic [DQ_FORMAT_W-1:0] {
    DESC_VERSION_BASE     = 3'd0,
    DESC_VERSION_FOV      = 3'd1,
    DESC_VERSION_INT8     = 3'd2,
    DESC_VERSION_HINT     = 3'd3,
    DESC_VERSION_PROPOSAL = 3'd4
  } desc_version_e;

  typedef enum int unsigned {FOV_CTRL_ENABLE = 0} fov_ctrl_bit_e;

  // HINT_CTRL fields and the reset values of the hint registers
  parameter int unsigned HINT_CTRL_READ_BIT = 0;
  parameter int unsigned HINT_CTRL_WRITE_BIT = 1;
  parameter int unsigned HINT_CTRL_DILATE_LSB = 4;
  parameter int unsigned HINT_CTRL_REFRESH_LSB = 8;
  parameter int unsigned HINT_CTRL_PHASE_LSB = 16;
  parameter logic [DILATE_W-1:0] DILATE_RESET = 3'd1;
  parameter logic [FIX_W-1:0] MARGIN_RESET = 24'h00_8000;

  typedef enum int unsigned {HINT_STATUS_STALE = 0} hint_status_bit_e;

  // CONTACT fields
  parameter int unsigned CONTACT_W = 4;
  parameter int unsigned CONTACT_PROPOSAL_BIT = 4;
  parameter int unsigned CONTACT_P_LSB = 5;
  parameter int unsigned CONTACT_WMIN_LSB = 16;

  // count codes, 2^(c-1) main samples for a code c above zero
  typedef logic [PROP_COUNT_W-1:0] prop_count_t;
  typedef prop_count_t [SEG_MAX-1:0] prop_counts_t;

  function automatic logic [CNT_W-1:0] prop_count_samples(prop_count_t code);
    return (code == '0) ? '0 : CNT_W'(1) << (code - 1'b1);
  endfunction

  // a work tile's rate as its log2: one ray per 1x1, 2x2 or 4x4 pixel block
  typedef enum logic [1:0] {
    RATE_1 = 2'd0,
    RATE_2 = 2'd1,
    RATE_4 = 2'd2
  } rate_e;

  // LEVEL register fields; SCALE holds bits 14:0 of a positive FP16 scale, taken times 2^-8
  parameter int unsigned LEVEL_INT8_BIT = 15;
  parameter int unsigned LEVEL_DENSE_BIT = 16;
  parameter int unsigned LEVEL_SCALE_LSB = 17;
  parameter int unsigned SCALE_W = FP16_W - 1;
  parameter logic [SCALE_W-1:0] LEVEL_SCALE_RESET = 15'h3C00;
  parameter int unsigned SCALE_EXP_W = 5;  // an INT8 level refuses an exponent field of 0 or 31

  // per-level encoder setup
  typedef struct packed {
    logic               int8;
    logic [SCALE_W-1:0] scale;
    logic               dense;
    logic [RES_W-1:0]   res;
  } level_cfg_t;

  // frame parameters, stable from frame start to frame done
  typedef struct packed {
    logic [TILES_W-1:0]                width_tiles;
    logic [TILES_W-1:0]                height_tiles;
    logic [15:0]                       cx;
    logic [15:0]                       cy;
    logic [FIX_W-1:0]                  inv_fx;
    logic [FIX_W-1:0]                  inv_fy;
    logic [2:0][2:0][FIX_W-1:0]        rot;
    logic [2:0][FIX_W-1:0]             trans;
    logic [FIX_W-1:0]                  dt;
    logic [SEG_TABLE_ENTRIES-1:0][3:0] seg_table;
    logic [CONTACT_W-1:0]              contact;
    logic                              proposal;
    logic [PROP_P_W-1:0]               prop_p;
    logic [WMIN_W-1:0]                 wmin;
    logic [FIX_W-1:0]                  t_thresh;
    logic [DEPTH_W-1:0]                depth_scale;
    logic [2:0][15:0]                  bg;
    logic [2:0][HASH_W-1:0]            hash_k;
    level_cfg_t [NUM_LEVELS-1:0]       level;
    logic [AXI_ADDR_W-1:0]             rgba_base;
    logic [AXI_ADDR_W-1:0]             depth_base;
    logic                              fov_enable;
    logic [GAZE_W-1:0]                 gaze_x;
    logic [GAZE_W-1:0]                 gaze_y;
    logic [RADIUS_W-1:0]               radius1;
    logic [RADIUS_W-1:0]               radius2;
    logic                              hint_read;
    logic                              hint_write;
    logic [DILATE_W-1:0]               dilate;
    logic [REFRESH_W-1:0]              refresh;
    logic [PHASE_W-1:0]                phase;
    logic [FIX_W-1:0]                  margin;
    logic [FLOOR_W-1:0]                alpha_floor;
    logic [AXI_ADDR_W-1:0]             hint_base;
    logic [AXI_ADDR_W-1:0]             prev_hint_base;
  } frame_cfg_t;

  // box of occupied coarse cells, inclusive bounds per axis, from the scene loader
  typedef struct packed {
    logic                  empty;
    logic [2:0][BOX_W-1:0] lo;
    logic [2:0][BOX_W-1:0] hi;
  } occ_box_t;

  // ray generator to ray table, one per lane
  typedef struct packed {
    logic [2:0][FIX_W-1:0] org;
    logic [2:0][FIX_W-1:0] dir;
    logic [2:0][INV_W-1:0] inv;
    logic [2:0]            parallel;
    logic [FIX_W-1:0]      t_far;
  } geom_t;

  // pix is the ray's block in its work tile, 16 by + bx; an outside ray's block lies
  // outside the image and only completes its context's count; t_near is the ray's start, grid
  // point k0 of its hint, so the marcher takes it as grid point 0
  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [PIX_W-1:0] pix;
    logic             outside;
    logic             hit;
    logic [FIX_W-1:0] t_near;
    geom_t            geom;
  } ray_t;

  // a granted work tile: its top-left output tile and its rate
  typedef struct packed {
    logic [CTX_W-1:0]   ctx;
    logic [TILES_W-1:0] tile_x;
    logic [TILES_W-1:0] tile_y;
    rate_e              rate;
  } tile_open_t;

  // ray table to marcher, one per lane. The first main segment after a proposal segment
  // carries that segment's count codes.
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic              first;
    logic              proposal;
    logic              main_first;
    prop_counts_t      counts;
    logic [CNT_W-1:0]  len;
    logic [FIX_W-1:0]  t_start;
    geom_t             geom;
  } march_req_t;

  // marcher to ray table, one per lane. A main segment reports done and never ended.
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic              proposal;
    logic [CNT_W-1:0]  count;
    logic [FIX_W-1:0]  next_t;
    logic              ended;
    logic              done;
    logic              contact;
  } seg_end_t;

  // one sample position, head set for a proposal sample
  typedef struct packed {
    logic [SLOT_W-1:0]     slot;
    logic [IDX_W-1:0]      idx;
    logic                  head;
    logic [2:0][FIX_W-1:0] pos;
    logic [FIX_W-1:0]      t;
    logic [FIX_W-1:0]      delta;
  } sample_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [IDX_W-1:0]  idx;
  } tag_t;

  // encoder to tag manager
  typedef struct packed {
    tag_t                                tag;
    logic                                head;
    logic [FIX_W-1:0]                    t;
    logic [FIX_W-1:0]                    delta;
    logic [NUM_FEATURES-1:0][FP16_W-1:0] feat;
  } enc_out_t;

  // feature store, per level eight corner reads
  typedef logic [NUM_LEVELS-1:0][NUM_BANKS-1:0][BANK_ADDR_W-1:0] feat_addr_t;
  typedef logic [NUM_LEVELS-1:0][NUM_BANKS-1:0][2*FP16_W-1:0] feat_data_t;

  typedef struct packed {
    logic [LEVEL_W-1:0]     level;
    logic [BANK_ADDR_W-1:0] index;
    logic [AXI_DATA_W-1:0]  data;
  } feat_wr_t;

  typedef struct packed {
    logic                  fine;
    logic [OCC_ADDR_W-1:0] addr;
    logic [AXI_DATA_W-1:0] data;
  } occ_wr_t;

  // mlp response payload
  typedef struct packed {
    logic [FP16_W-1:0] blue;
    logic [FP16_W-1:0] green;
    logic [FP16_W-1:0] red;
    logic [FP16_W-1:0] sigma;
  } mlp_result_t;

  // ray table to tag manager
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [CNT_W-1:0]  count;
  } seg_count_t;

  // tag manager to compositor
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [CNT_W-1:0]  idx;
  } pick_t;

  // return buffer entry as read by the compositor
  typedef struct packed {
    logic             valid;
    logic             next_valid;
    logic             head;
    mlp_result_t      result;
    logic [FIX_W-1:0] t;
    logic [FIX_W-1:0] delta;
  } rb_entry_t;

  // written slot in one-hot groups, registered by the compositor so that no slot register
  // drives the per-slot decoders of the tag manager and the ray table lanes
  parameter int unsigned LANE_SLOTS = NUM_SLOTS / NUM_LANES;
  parameter int unsigned HB_LOW_N = 32;
  parameter int unsigned HB_HIGH_N = (NUM_SLOTS + HB_LOW_N - 1) / HB_LOW_N;
  parameter int unsigned WR_LOW_N = 16;
  parameter int unsigned WR_HIGH_N = (LANE_SLOTS + WR_LOW_N - 1) / WR_LOW_N;

  // compositor to tag manager
  typedef struct packed {
    logic [SLOT_W-1:0]    slot;
    logic [CNT_W-1:0]     next_idx;
    logic [CNT_W-1:0]     composited;
    logic                 terminate;
    logic [HB_HIGH_N-1:0] hot_high;
    logic [HB_LOW_N-1:0]  hot_low;
  } handback_t;

  // per-ray record. The pass bit comes from the ray table's slot state with every read.
  typedef struct packed {
    logic                  proposal;
    logic [FIX_W-1:0]      trans;
    logic [2:0][FIX_W-1:0] color;
    logic [FIX_W-1:0]      depth;
    logic                  front_found;
    logic [HINT_W-1:0]     front;
    logic [FIX_W-1:0]      trans_p;
    prop_counts_t          counts;
  } acc_t;

  typedef struct packed {
    logic [SLOT_W-1:0]                   slot;
    logic                                terminate;
    acc_t                                acc;
    logic [NUM_LANES-1:0][WR_HIGH_N-1:0] hot_high;
    logic [NUM_LANES-1:0][WR_LOW_N-1:0]  hot_low;
  } acc_wr_t;

  parameter int unsigned ACC_READ_LATENCY = 2;
  parameter int unsigned RB_READ_LATENCY = 2;
  parameter int unsigned FEAT_READ_LATENCY = 2;

  // finished pixel for the tile buffer
  typedef struct packed {
    logic [CTX_W-1:0]       ctx;
    logic [PIX_W-1:0]       pix;
    logic                   outside;
    logic [3:0][FP16_W-1:0] rgba;
    logic [DEPTH_W-1:0]     depth;
    logic [HINT_W-1:0]      hint;
  } pixel_t;

  // axi client channels, 32-byte incrementing bursts
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]  len;
  } axi_addr_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [1:0]            resp;
    logic                  last;
  } axi_rdata_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic                  last;
  } axi_wdata_t;

  typedef enum logic [1:0] {
    AXI_RESP_OKAY   = 2'b00,
    AXI_RESP_EXOKAY = 2'b01,
    AXI_RESP_SLVERR = 2'b10,
    AXI_RESP_DECERR = 2'b11
  } axi_resp_e;

  // what the encoder input did in a cycle of its window, one cause a cycle
  typedef enum logic [2:0] {
    ENC_CYCLE_TOOK  = 3'd0,
    ENC_CYCLE_KILL  = 3'd1,
    ENC_CYCLE_HELD  = 3'd2,
    ENC_CYCLE_GAP   = 3'd3,
    ENC_CYCLE_OPEN  = 3'd4,
    ENC_CYCLE_EMPTY = 3'd5
  } enc_cycle_e;

  // what a marcher lane did in a cycle, one state a cycle, with its points and skips
  typedef enum logic [1:0] {
    LANE_CYCLE_ISSUE       = 2'd0,
    LANE_CYCLE_CREDIT      = 2'd1,
    LANE_CYCLE_NO_ELIGIBLE = 2'd2,
    LANE_CYCLE_NO_THREAD   = 2'd3
  } lane_cycle_e;

  parameter int unsigned LANE_EVENT_W = 3;

  typedef struct packed {
    lane_cycle_e             cycle;
    logic [LANE_EVENT_W-1:0] points;
    logic [LANE_EVENT_W-1:0] skips;
  } lane_perf_t;

  // event strobes for the performance counters
  typedef struct packed {
    logic [2:0]                     rays;
    logic                           emitted;
    logic                           enc_issue;
    logic                           mlp_issue;
    logic                           mlp_issue_proposal;
    logic                           mlp_stall;
    logic                           composited;
    logic [SQUASH_CNT_W-1:0]        squashed;
    logic                           segment;
    logic [SLOT_W:0]                slots_in_use;
    logic                           bin_full;
    logic                           bin_aged;
    logic                           bin_early;
    logic [$clog2(BIN_DEPTH+1)-1:0] bin_aged_count;
    logic                           terminated;
    logic                           term_last;
    enc_cycle_e                     enc_cycle;
    lane_perf_t [NUM_LANES-1:0]     lane;
    logic                           tile_written;
    logic [LANE_W:0]                hinted;
    logic [SKIP_W-1:0]              hint_skipped;
  } perf_event_t;

  // overlap of the read and written hint surfaces at full width, the reference of the job
  // unit's pipelined checks
  function automatic logic hint_overlap_of(logic [1:0] read_write, logic [AXI_ADDR_W-1:0] base,
                                           logic [AXI_ADDR_W-1:0] prev_base,
                                           logic [TILES_W-1:0] width, logic [TILES_W-1:0] height);
    logic [AXI_ADDR_W:0] distance;
    distance = (base > prev_base) ? base - prev_base : prev_base - base;
    return (&read_write) && (distance < (AXI_ADDR_W + 1)'(HINT_TILE_BYTES) * width * height);
  endfunction

endpackage
