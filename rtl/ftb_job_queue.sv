`include "ftb_assert.svh"

module ftb_job_queue
  import ftb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // register writes, landing in the completing apb cycle
    input  logic                           ctrl_write_i,
    input  logic                           base_lo_write_i,
    input  logic                           base_hi_write_i,
    input  logic                           size_write_i,
    input  logic                           prod_write_i,
    input  logic                           cons_write_i,
    input  logic          [APB_DATA_W-1:0] write_data_i,
    output logic                           enable_o,
    output desc_version_e                  format_o,
    output logic                           running_o,
    output logic                           halted_o,
    output logic          [APB_DATA_W-1:0] base_lo_o,
    output logic          [APB_DATA_W-1:0] base_hi_o,
    output logic          [DQ_INDEX_W-1:0] size_o,
    output logic          [DQ_INDEX_W-1:0] prod_o,
    output logic          [DQ_INDEX_W-1:0] cons_o,

    // engine state
    input logic frame_busy_i,
    input logic frame_done_i,
    input logic engine_idle_i,
    input logic loading_i,
    input logic load_pending_i,
    input logic scene_valid_i,
    input logic loader_done_i,
    input logic loader_error_i,

    // live foveation registers, taken by a LATE_GAZE descriptor
    input logic [APB_DATA_W-1:0] fov_gaze_i,
    input logic [APB_DATA_W-1:0] fov_radii_i,

    // scene load and frame start from a descriptor
    output logic                        load_wait_o,
    output logic                        load_start_o,
    output logic       [AXI_ADDR_W-1:0] load_base_o,
    output logic                        frame_start_o,
    output frame_cfg_t                  cfg_o,
    output logic       [ 2*TILES_W-1:0] tiles_o,

    // interrupt events
    output logic empty_o,
    output logic read_error_o,
    output logic bad_o,
    output logic no_scene_o,

    // descriptor reader
    output logic       ar_valid_o,
    input  logic       ar_ready_i,
    output axi_addr_t  ar_o,
    input  logic       r_valid_i,
    output logic       r_ready_o,
    input  axi_rdata_t r_i
);

  localparam int unsigned WORDS_PER_BEAT = AXI_DATA_W / APB_DATA_W;
  localparam int unsigned BEAT_W = $clog2(DESC_BEATS);
  localparam int unsigned RING_W = AXI_ADDR_W - $clog2(DESC_BYTES);
  localparam int unsigned NUM_POSE = 12;
  localparam int unsigned TILE_COUNT_W = 2 * TILES_W;
  localparam int unsigned BASE_HI_W = AXI_ADDR_W - APB_DATA_W;
  localparam logic signed [FIX_W:0] ORIGIN_MIN = -25'sh40_0000;
  localparam logic signed [FIX_W:0] ORIGIN_LIMIT = 25'sh48_0000;
  localparam int unsigned SURFACE_W = AXI_ADDR_W - 12;
  localparam int unsigned PAGE_SHIFT = 12 - $clog2(HINT_TILE_BYTES);
  localparam int unsigned NEAR_W = TILE_COUNT_W - PAGE_SHIFT;

  typedef enum logic [2:0] {
    QueueIdle,
    QueueAddr,
    QueueData,
    QueueCheck,
    QueueReady,
    QueueLoading
  } queue_state_e;

  // beat and lane of the descriptor word that stands for a register
  function automatic logic [BEAT_W-1:0] beat_of(logic [APB_ADDR_W-1:0] offset);
    return BEAT_W'(offset / APB_ADDR_W'(4 * WORDS_PER_BEAT));
  endfunction

  function automatic int unsigned lane_of(logic [APB_ADDR_W-1:0] offset);
    return (int'(offset) / 4) % WORDS_PER_BEAT;
  endfunction

  // registers
  logic enable_q;
  desc_version_e format_q;
  desc_version_e format_next;
  logic halted_q;
  logic [RING_W-1:0] base_q;
  logic [DQ_INDEX_W-1:0] size_q;
  logic [DQ_INDEX_W-1:0] prod_q;
  logic [DQ_INDEX_W-1:0] cons_q;
  logic [DQ_INDEX_W-1:0] cons_next;
  logic [DQ_INDEX_W-1:0] fetch_index;
  logic running;

  // fetch and dispatch
  queue_state_e state_q;
  logic queue_frame_q;
  logic drop_q;
  logic ar_valid_q;
  logic [RING_W-1:0] ar_entry_q;
  logic [BEAT_W-1:0] beat_q;
  logic [WORDS_PER_BEAT-1:0][APB_DATA_W-1:0] beat_words;
  logic [NUM_LEVELS-1:0][APB_DATA_W-1:0] level_words;
  logic beat_take;
  logic beat_last;
  logic read_error_q;
  logic fetch_start;
  logic fetch_end;
  logic halt;
  logic halt_read;
  logic halt_bad;
  logic halt_load;
  logic halt_no_scene;

  // fetched descriptor
  frame_cfg_t desc_q;
  logic [AXI_ADDR_W-1:0] scene_base_q;
  logic scene_load_q;
  logic late_gaze_q;
  logic address_bad_q;
  logic scene_address_bad_q;
  logic origin_bad;
  logic bad;
  logic bad_q;
  logic bad_next;
  logic scale_bad;
  logic scale_bad_q;
  logic scale_bad_next;
  logic malformed_q;
  logic hint_address_bad_q;
  logic [SURFACE_W:0] hint_distance;
  logic [SURFACE_W-1:0] hint_distance_neg;
  logic hint_near_q;
  logic [NEAR_W-1:0] hint_distance_q;
  logic [TILE_COUNT_W-1:0] tiles_product_q;
  logic hint_overlap;
  logic hint_bad;
  logic hint_bad_q;
  logic hint_bad_next;
  logic [TILE_COUNT_W-1:0] tiles_q;
  logic ready;
  logic fault;
  logic scene_settled;

  assign running = enable_q && !halted_q;

  function automatic logic [DQ_INDEX_W-1:0] ring_next(logic [DQ_INDEX_W-1:0] index,
                                                      logic [DQ_INDEX_W-1:0] size);
    return (index == size) ? '0 : index + 1'b1;
  endfunction

  // the entry after the one whose frame runs, or DQ_CONS when none runs
  assign cons_next = ring_next(cons_q, size_q);
  assign fetch_index = queue_frame_q ? cons_next : cons_q;

  // ring registers
  assign format_next = ctrl_write_i ? desc_version_e'(write_data_i[DQ_CTRL_FORMAT+:DQ_FORMAT_W])
      : format_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      format_q <= DESC_VERSION_BASE;
      base_q   <= '0;
      size_q   <= '0;
      prod_q   <= '0;
      cons_q   <= '0;
    end else begin
      if (ctrl_write_i) begin
        enable_q <= write_data_i[DQ_CTRL_ENABLE];
        format_q <= format_next;
      end
      if (base_lo_write_i) begin
        base_q[APB_DATA_W-9:0] <= write_data_i[APB_DATA_W-1:8];
      end
      if (base_hi_write_i) begin
        base_q[RING_W-1-:BASE_HI_W] <= write_data_i[BASE_HI_W-1:0];
      end
      if (size_write_i) begin
        size_q <= write_data_i[DQ_INDEX_W-1:0];
      end
      if (prod_write_i) begin
        prod_q <= write_data_i[DQ_INDEX_W-1:0];
      end
      if (cons_write_i) begin
        cons_q <= write_data_i[DQ_INDEX_W-1:0];
      end else if (frame_done_i && queue_frame_q) begin
        cons_q <= cons_next;
      end
    end
  end

  // a halt holds only while ENABLE stays set, so a write of zero clears it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halted_q <= 1'b0;
    end else if (ctrl_write_i && !write_data_i[0]) begin
      halted_q <= 1'b0;
    end else if (halt) begin
      halted_q <= 1'b1;
    end
  end

  assign enable_o  = enable_q;
  assign format_o  = format_q;
  assign running_o = running;
  assign halted_o  = halted_q;
  assign base_lo_o = {base_q[APB_DATA_W-9:0], 8'h00};
  assign base_hi_o = APB_DATA_W'(base_q[RING_W-1-:BASE_HI_W]);
  assign size_o    = size_q;
  assign prod_o    = prod_q;
  assign cons_o    = cons_q;

  // fetch
  assign fetch_start = (state_q == QueueIdle) && running && (fetch_index != prod_q);
  assign r_ready_o = 1'b1;
  assign beat_take = r_valid_i && (state_q == QueueData);
  assign beat_last = beat_take && (beat_q == BEAT_W'(DESC_BEATS - 1));
  assign fetch_end = beat_last && !drop_q && running;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q   <= 1'b0;
      ar_entry_q   <= '0;
      beat_q       <= '0;
      read_error_q <= 1'b0;
    end else begin
      if (fetch_start) begin
        ar_valid_q <= 1'b1;
        ar_entry_q <= base_q + RING_W'(fetch_index);
      end else if (ar_ready_i) begin
        ar_valid_q <= 1'b0;
      end

      if (fetch_start) begin
        beat_q       <= '0;
        read_error_q <= 1'b0;
      end else if (beat_take) begin
        beat_q <= beat_q + 1'b1;
        if (r_i.resp != AXI_RESP_OKAY) begin
          read_error_q <= 1'b1;
        end
      end
    end
  end

  assign ar_valid_o = ar_valid_q;
  assign ar_o.addr  = {ar_entry_q, 8'h00};
  assign ar_o.len   = AXI_LEN_W'(DESC_BEATS - 1);

  // descriptor fields, placed as the beats arrive
  assign beat_words = r_i.data;

  always_comb begin
    for (int l = 0; l < NUM_LEVELS; l++) begin
      level_words[l] = beat_words[lane_of(REG_LEVEL_BASE+APB_ADDR_W'(4*l))];
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_take) begin
      if (beat_q == beat_of(REG_HINT_CTRL)) begin
        desc_q.hint_read <= beat_words[lane_of(REG_HINT_CTRL)][HINT_CTRL_READ_BIT];
        desc_q.hint_write <= beat_words[lane_of(REG_HINT_CTRL)][HINT_CTRL_WRITE_BIT];
        desc_q.dilate <= beat_words[lane_of(REG_HINT_CTRL)][HINT_CTRL_DILATE_LSB+:DILATE_W];
        desc_q.refresh <= beat_words[lane_of(REG_HINT_CTRL)][HINT_CTRL_REFRESH_LSB+:REFRESH_W];
        desc_q.phase <= beat_words[lane_of(REG_HINT_CTRL)][HINT_CTRL_PHASE_LSB+:PHASE_W];
        desc_q.margin <= beat_words[lane_of(REG_MARGIN)][FIX_W-1:0];
        desc_q.alpha_floor <= beat_words[lane_of(REG_ALPHA_FLOOR)][FLOOR_W-1:0];
      end
      if (beat_q == beat_of(REG_HINT_BASE_LO)) begin
        desc_q.hint_base <= {
          beat_words[lane_of(REG_HINT_BASE_HI)][BASE_HI_W-1:0],
          beat_words[lane_of(REG_HINT_BASE_LO)]
        };
      end
      if (beat_q == beat_of(REG_PREV_HINT_BASE_LO)) begin
        desc_q.prev_hint_base <= {
          beat_words[lane_of(REG_PREV_HINT_BASE_HI)][BASE_HI_W-1:0],
          beat_words[lane_of(REG_PREV_HINT_BASE_LO)]
        };
      end
      if (beat_q == beat_of(REG_SCENE_BASE_LO)) begin
        scene_base_q <= {
          beat_words[lane_of(REG_SCENE_BASE_HI)][BASE_HI_W-1:0],
          beat_words[lane_of(REG_SCENE_BASE_LO)]
        };
        desc_q.rgba_base <= {
          beat_words[lane_of(REG_RGBA_BASE_HI)][BASE_HI_W-1:0],
          beat_words[lane_of(REG_RGBA_BASE_LO)]
        };
        desc_q.depth_base <= {
          beat_words[lane_of(REG_DEPTH_BASE_HI)][BASE_HI_W-1:0],
          beat_words[lane_of(REG_DEPTH_BASE_LO)]
        };
        scene_address_bad_q <= |beat_words[lane_of(REG_SCENE_BASE_LO)][11:0];
        address_bad_q <= |{beat_words[lane_of(
            REG_RGBA_BASE_LO
        )][11:0], beat_words[lane_of(
            REG_DEPTH_BASE_LO
        )][11:0]};
      end
      if (beat_q == beat_of(REG_IMG_TILES)) begin
        desc_q.width_tiles  <= beat_words[lane_of(REG_IMG_TILES)][TILES_W-1:0];
        desc_q.height_tiles <= beat_words[lane_of(REG_IMG_TILES)][2*TILES_W-1:TILES_W];
        desc_q.cx           <= beat_words[lane_of(REG_PRINCIPAL)][15:0];
        desc_q.cy           <= beat_words[lane_of(REG_PRINCIPAL)][31:16];
        desc_q.inv_fx       <= beat_words[lane_of(REG_INV_FX)][FIX_W-1:0];
        desc_q.inv_fy       <= beat_words[lane_of(REG_INV_FY)][FIX_W-1:0];
      end
      for (int p = 0; p < NUM_POSE; p++) begin
        if (beat_q == beat_of(REG_POSE_BASE + APB_ADDR_W'(4 * p))) begin
          if (p % 4 == 3) begin
            desc_q.trans[p/4] <= beat_words[lane_of(REG_POSE_BASE+APB_ADDR_W'(4*p))][FIX_W-1:0];
          end else begin
            desc_q.rot[p/4][p%4] <= beat_words[lane_of(REG_POSE_BASE+APB_ADDR_W'(4*p))][FIX_W-1:0];
          end
        end
      end
      if (beat_q == beat_of(REG_DT)) begin
        desc_q.dt <= beat_words[lane_of(REG_DT)][FIX_W-1:0];
        desc_q.t_thresh <= beat_words[lane_of(REG_T_THRESH)][FIX_W-1:0];
        desc_q.depth_scale <= beat_words[lane_of(REG_DEPTH_SCALE)][DEPTH_W-1:0];
        desc_q.bg[0] <= beat_words[lane_of(REG_BG_RG)][15:0];
        desc_q.bg[1] <= beat_words[lane_of(REG_BG_RG)][31:16];
        desc_q.bg[2] <= beat_words[lane_of(REG_BG_B)][15:0];
        desc_q.seg_table <= {
          beat_words[lane_of(REG_SEG_TABLE1)], beat_words[lane_of(REG_SEG_TABLE0)]
        };
        desc_q.contact <= beat_words[lane_of(REG_CONTACT)][CONTACT_W-1:0];
        desc_q.proposal <= beat_words[lane_of(REG_CONTACT)][CONTACT_PROPOSAL_BIT];
        desc_q.prop_p <= beat_words[lane_of(REG_CONTACT)][CONTACT_P_LSB+:PROP_P_W];
        desc_q.wmin <= beat_words[lane_of(REG_CONTACT)][CONTACT_WMIN_LSB+:WMIN_W];
      end
      for (int k = 0; k < 3; k++) begin
        if (beat_q == beat_of(REG_HASH_K0 + APB_ADDR_W'(4 * k))) begin
          desc_q.hash_k[k] <= beat_words[lane_of(REG_HASH_K0+APB_ADDR_W'(4*k))][HASH_W-1:0];
        end
      end
      if (beat_q == beat_of(REG_FOV_CTRL)) begin
        desc_q.fov_enable <= beat_words[lane_of(REG_FOV_CTRL)][FOV_CTRL_ENABLE];
        desc_q.gaze_x     <= beat_words[lane_of(REG_FOV_GAZE)][GAZE_W-1:0];
        desc_q.gaze_y     <= beat_words[lane_of(REG_FOV_GAZE)][2*GAZE_W-1:GAZE_W];
        desc_q.radius1    <= beat_words[lane_of(REG_FOV_RADII)][RADIUS_W-1:0];
        desc_q.radius2    <= beat_words[lane_of(REG_FOV_RADII)][2*RADIUS_W-1:RADIUS_W];
      end
      for (int l = 0; l < NUM_LEVELS; l++) begin
        if (beat_q == beat_of(REG_LEVEL_BASE + APB_ADDR_W'(4 * l))) begin
          desc_q.level[l].res   <= level_words[l][RES_W-1:0];
          desc_q.level[l].int8  <= level_words[l][LEVEL_INT8_BIT];
          desc_q.level[l].dense <= level_words[l][LEVEL_DENSE_BIT];
          desc_q.level[l].scale <= level_words[l][LEVEL_SCALE_LSB+:SCALE_W];
        end
      end
    end
  end

  // checks, one cycle after the last beat
  always_comb begin
    origin_bad = 1'b0;
    for (int i = 0; i < 3; i++) begin
      if (($signed(
              {desc_q.trans[i][FIX_W-1], desc_q.trans[i]}
          ) < ORIGIN_MIN) || ($signed(
              {desc_q.trans[i][FIX_W-1], desc_q.trans[i]}
          ) >= ORIGIN_LIMIT)) begin
        origin_bad = 1'b1;
      end
    end
  end

  always_comb begin
    scale_bad = 1'b0;
    for (int l = 0; l < NUM_LEVELS; l++) begin
      if (desc_q.level[l].int8 && ((desc_q.level[l].scale[SCALE_W-1-:SCALE_EXP_W] == '0)
          || (desc_q.level[l].scale[SCALE_W-1-:SCALE_EXP_W] == '1))) begin
        scale_bad = 1'b1;
      end
    end
  end

  assign bad = origin_bad || address_bad_q || (scene_load_q && scene_address_bad_q)
      || (desc_q.width_tiles == '0) || (desc_q.height_tiles == '0);
  assign bad_next = (state_q == QueueCheck) ? bad : bad_q;
  assign scale_bad_next = (state_q == QueueCheck) ? scale_bad : scale_bad_q;

  // Hint surfaces, checked from stages that follow the descriptor fields every cycle. The
  // previous hint base comes with beat 5 and the tile counts with beat 2, so both stages have
  // settled by the check cycle, which is at least two cycles after beat 5.
  assign hint_distance = {1'b0, desc_q.hint_base[AXI_ADDR_W-1:12]}
      - {1'b0, desc_q.prev_hint_base[AXI_ADDR_W-1:12]};
  assign hint_distance_neg = desc_q.prev_hint_base[AXI_ADDR_W-1:12]
      - desc_q.hint_base[AXI_ADDR_W-1:12];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hint_near_q        <= 1'b0;
      hint_distance_q    <= '0;
      tiles_product_q    <= '0;
      hint_address_bad_q <= 1'b0;
    end else begin
      if (hint_distance[SURFACE_W]) begin
        hint_near_q     <= hint_distance_neg[SURFACE_W-1:NEAR_W] == '0;
        hint_distance_q <= hint_distance_neg[NEAR_W-1:0];
      end else begin
        hint_near_q     <= hint_distance[SURFACE_W-1:NEAR_W] == '0;
        hint_distance_q <= hint_distance[NEAR_W-1:0];
      end
      tiles_product_q <= TILE_COUNT_W'(desc_q.width_tiles) * TILE_COUNT_W'(desc_q.height_tiles);
      hint_address_bad_q <= |{desc_q.hint_base[11:0], desc_q.prev_hint_base[11:0]};
    end
  end

  assign hint_overlap = desc_q.hint_read && desc_q.hint_write && hint_near_q
      && ({hint_distance_q, PAGE_SHIFT'(0)} < tiles_product_q);
  assign hint_bad = hint_address_bad_q || hint_overlap;
  assign hint_bad_next = (state_q == QueueCheck) ? hint_bad : hint_bad_q;

  // The scale check counts from version 2 and the hint checks from version 3, as FORMAT stands in
  // the cycle the frame would be accepted. They are combined with the version from the next
  // values of each, so that the start decision reads one flop as it did before the checks.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bad_q       <= 1'b0;
      scale_bad_q <= 1'b0;
      hint_bad_q  <= 1'b0;
      malformed_q <= 1'b0;
      tiles_q     <= '0;
    end else begin
      bad_q <= bad_next;
      scale_bad_q <= scale_bad_next;
      hint_bad_q <= hint_bad_next;
      malformed_q <= bad_next || (scale_bad_next && (format_next >= DESC_VERSION_INT8))
          || (hint_bad_next && (format_next >= DESC_VERSION_HINT));
      if (state_q == QueueCheck) begin
        tiles_q <= tiles_product_q;
      end
    end
  end

  // dispatch of the checked descriptor
  assign fault = read_error_q || malformed_q;
  assign ready = (state_q == QueueReady) && running && !fault;
  assign load_wait_o = ready && scene_load_q;
  assign load_start_o = load_wait_o && engine_idle_i && !load_pending_i;
  assign scene_settled = !frame_busy_i && !loading_i && !load_pending_i;
  assign frame_start_o = ready && !scene_load_q && scene_settled && scene_valid_i;

  // a faulty descriptor halts the queue only once the frame ahead of it is done,
  // so that DQ_CONS and the interrupt name the faulty entry
  assign halt_read = (state_q == QueueReady) && running && read_error_q && !queue_frame_q;
  assign halt_bad = (state_q == QueueReady) && running && malformed_q && !read_error_q
      && !queue_frame_q;
  assign halt_load = (state_q == QueueLoading) && loader_done_i && loader_error_i
      && !drop_q && enable_q;
  assign halt_no_scene = ready && !scene_load_q && scene_settled && !scene_valid_i;
  assign halt = halt_read || halt_bad || halt_load || halt_no_scene;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= QueueIdle;
      drop_q        <= 1'b0;
      queue_frame_q <= 1'b0;
      scene_load_q  <= 1'b0;
      late_gaze_q   <= 1'b0;
    end else begin
      unique case (state_q)
        QueueIdle: begin
          drop_q <= 1'b0;
          if (fetch_start) begin
            state_q <= QueueAddr;
          end
        end
        QueueAddr: begin
          if (ar_ready_i) begin
            state_q <= QueueData;
          end
        end
        QueueData: begin
          if (beat_last) begin
            state_q <= fetch_end ? QueueCheck : QueueIdle;
          end
        end
        QueueCheck: begin
          state_q <= running ? QueueReady : QueueIdle;
        end
        QueueReady: begin
          if (!running || halt_read || halt_bad || frame_start_o || halt_no_scene) begin
            state_q <= QueueIdle;
          end else if (load_start_o) begin
            state_q <= QueueLoading;
          end
        end
        QueueLoading: begin
          if (loader_done_i) begin
            state_q <= (loader_error_i || drop_q || !running) ? QueueIdle : QueueReady;
          end
        end
        default: state_q <= QueueIdle;
      endcase

      // a fetch or load under way when the queue stops is dropped at its end
      if ((state_q inside {QueueAddr, QueueData, QueueLoading}) && !running) begin
        drop_q <= 1'b1;
      end

      if (load_start_o) begin
        scene_load_q <= 1'b0;
      end else if (beat_take && (beat_q == beat_of(REG_CTRL))) begin
        scene_load_q <= beat_words[lane_of(REG_CTRL)][DESC_FLAG_SCENE_LOAD];
      end

      if (beat_take && (beat_q == beat_of(REG_CTRL))) begin
        late_gaze_q <= beat_words[lane_of(REG_CTRL)][DESC_FLAG_LATE_GAZE];
      end

      if (frame_start_o) begin
        queue_frame_q <= 1'b1;
      end else if (frame_done_i) begin
        queue_frame_q <= 1'b0;
      end
    end
  end

  // words and bits beyond the ring's version are dropped as FORMAT stands in the accept cycle, so
  // stale ring contents written for an older block cannot turn foveation, INT8, hints or
  // proposals on
  always_comb begin
    cfg_o = desc_q;
    if (format_q < DESC_VERSION_PROPOSAL) begin
      cfg_o.proposal = 1'b0;
      cfg_o.prop_p   = '0;
      cfg_o.wmin     = '0;
    end
    if (format_q < DESC_VERSION_HINT) begin
      cfg_o.hint_read      = 1'b0;
      cfg_o.hint_write     = 1'b0;
      cfg_o.dilate         = DILATE_RESET;
      cfg_o.refresh        = '0;
      cfg_o.phase          = '0;
      cfg_o.margin         = MARGIN_RESET;
      cfg_o.alpha_floor    = '0;
      cfg_o.hint_base      = '0;
      cfg_o.prev_hint_base = '0;
    end
    if (format_q < DESC_VERSION_INT8) begin
      for (int l = 0; l < NUM_LEVELS; l++) begin
        cfg_o.level[l].int8  = 1'b0;
        cfg_o.level[l].scale = LEVEL_SCALE_RESET;
      end
    end
    if (format_q == DESC_VERSION_BASE) begin
      cfg_o.fov_enable = 1'b0;
      cfg_o.gaze_x     = '0;
      cfg_o.gaze_y     = '0;
      cfg_o.radius1    = '0;
      cfg_o.radius2    = '0;
    end else if (late_gaze_q) begin
      cfg_o.gaze_x  = fov_gaze_i[GAZE_W-1:0];
      cfg_o.gaze_y  = fov_gaze_i[2*GAZE_W-1:GAZE_W];
      cfg_o.radius1 = fov_radii_i[RADIUS_W-1:0];
      cfg_o.radius2 = fov_radii_i[2*RADIUS_W-1:RADIUS_W];
    end
  end

  assign load_base_o  = scene_base_q;
  assign tiles_o      = tiles_q;

  assign empty_o      = frame_done_i && queue_frame_q && (cons_next == prod_q);
  assign read_error_o = halt_read;
  assign bad_o        = halt_bad;
  assign no_scene_o   = halt_no_scene;

  `FTB_ASSERT_HS(ar_stable, ar_valid_o, ar_ready_i, ar_o)
  `FTB_ASSERT(ar_only_in_addr, ar_valid_o |-> state_q == QueueAddr)
  `FTB_ASSERT(beat_expected, r_valid_i |-> state_q == QueueData)
  `FTB_ASSERT(last_on_eighth_beat, beat_take |-> r_i.last == (beat_q == BEAT_W'(DESC_BEATS - 1)))
  `FTB_ASSERT(start_when_free, frame_start_o |-> !frame_busy_i && !queue_frame_q)
  `FTB_ASSERT(load_when_idle, load_start_o |-> engine_idle_i && !frame_busy_i)
  `FTB_ASSERT(
      no_ring_write_while_running,
      (base_lo_write_i || base_hi_write_i || size_write_i || cons_write_i) |-> !running && !frame_busy_i)
  `FTB_ASSERT(halt_implies_enable, halted_q |-> enable_q)
  `FTB_ASSERT(
      malformed_at_version,
      malformed_q == (bad_q || (scale_bad_q && (format_q >= DESC_VERSION_INT8)) || (hint_bad_q && (format_q >= DESC_VERSION_HINT))))
  `FTB_ASSERT(
      hint_check_settled,
      state_q == QueueCheck |-> hint_overlap == hint_overlap_of(
      {desc_q.hint_read, desc_q.hint_write}, {desc_q.hint_base[AXI_ADDR_W-1:12], 12'h000},
      {desc_q.prev_hint_base[AXI_ADDR_W-1:12], 12'h000}, desc_q.width_tiles, desc_q.height_tiles
      ) && (tiles_product_q == TILE_COUNT_W'(desc_q.width_tiles) * TILE_COUNT_W'(desc_q.height_tiles)) && hint_address_bad_q == |{desc_q.hint_base[11:0], desc_q.prev_hint_base[11:0]})
  `FTB_ASSERT(
      no_hints_below_version_3,
      frame_start_o && (format_q < DESC_VERSION_HINT) |-> !cfg_o.hint_read && !cfg_o.hint_write)
  `FTB_ASSERT(
      no_proposal_below_version_4,
      frame_start_o && (format_q < DESC_VERSION_PROPOSAL) |-> !cfg_o.proposal && cfg_o.prop_p == '0 && cfg_o.wmin == '0)
  `FTB_ASSERT(indices_in_ring, (prod_q <= size_q) && (cons_q <= size_q))
  `FTB_ASSERT(halt_between_frames, halt |-> !queue_frame_q)
  `FTB_ASSERT(cons_only_on_queue_done,
              !cons_write_i && !(frame_done_i && queue_frame_q) |=> $stable(cons_q))
  `FTB_ASSERT(frame_after_loads, frame_start_o |-> !loading_i && !load_pending_i)
  `FTB_ASSERT(one_halt, $onehot0({halt_read, halt_bad, halt_load, halt_no_scene}))
  `FTB_ASSERT_KNOWN(ar_valid_known, ar_valid_o)
  `FTB_ASSERT_KNOWN(start_known, frame_start_o)
  `FTB_COVER(prefetch_during_frame, fetch_start && frame_busy_i)
  `FTB_COVER(fetch_dropped, beat_last && drop_q)
  `FTB_COVER(fault_held_behind_frame, (state_q == QueueReady) && fault && queue_frame_q)
  `FTB_COVER(frame_behind_register_load, ready && !scene_load_q && (loading_i || load_pending_i))

endmodule
