`include "ftb_assert.svh"

module ftb_marcher_lane
  import ftb_pkg::*;
#(
    parameter int unsigned Lane = 0,
    parameter int unsigned NumThreads = 16,
    parameter int unsigned QueueDepth = 16,
    parameter int unsigned SegEndDepth = 2,
    parameter int unsigned RecipW = 27,
    parameter int unsigned RecipExp = 26,
    localparam int unsigned CreditW = $clog2(QueueDepth + 1),
    localparam int unsigned RayAddrW = SLOT_W - LANE_W,
    localparam int unsigned SegCountW = $clog2(SegEndDepth + 1)
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [    FIX_W-1:0] dt_i,
    input logic [   RecipW-1:0] recip_i,
    input logic [          3:0] contact_i,
    input logic [NUM_SLOTS-1:0] slot_dead_i,

    input logic    occ_wr_valid_i,
    input occ_wr_t occ_wr_i,

    input  logic       req_valid_i,
    output logic       req_ready_o,
    input  march_req_t req_i,

    output logic     seg_end_valid_o,
    input  logic     seg_end_ready_i,
    output seg_end_t seg_end_o,

    output logic    sample_valid_o,
    input  logic    sample_ready_i,
    output sample_t sample_o,

    output logic       busy_o,
    output lane_perf_t perf_o
);

  localparam int unsigned RayDepth = 1 << RayAddrW;
  localparam int unsigned TW = FIX_W + 1;
  localparam int unsigned ThreadW = (NumThreads > 1) ? $clog2(NumThreads) : 1;
  localparam int unsigned BoundW = 29;
  localparam int unsigned PipeDepth = 6;
  localparam int unsigned FlightW = $clog2(PipeDepth + 2);
  localparam int unsigned CoarseDepth = SCENE_COARSE_BEATS;
  localparam int unsigned CoarseAddrW = $clog2(CoarseDepth);
  localparam int unsigned CellW = 4;
  localparam int unsigned FineW = 2;
  localparam int unsigned WordW = 64;
  localparam int unsigned BoundMarginShift = 13;
  localparam int unsigned SpecAhead = 2;
  localparam logic [BoundW-1:0] ParallelBound = BoundW'(1 << 28);
  localparam logic [FIX_W-1:0] TMax = '1;

  typedef struct packed {
    logic [ThreadW-1:0] thread;
    logic               beyond;
    logic               last;
    logic [TW-1:0]      t_next;
  } point_tag_t;

  typedef struct packed {
    logic [SLOT_W-1:0]     slot;
    logic [IDX_W-1:0]      idx;
    logic [2:0][FIX_W-1:0] pos;
    logic [FIX_W-1:0]      t;
  } queue_entry_t;

  typedef struct packed {
    logic             prev_occupied;
    logic [FIX_W-1:0] t;
  } resume_t;

  function automatic logic [NumThreads-1:0] lowest(logic [NumThreads-1:0] request);
    return request & (~request + 1'b1);
  endfunction

  function automatic logic [ThreadW-1:0] encode(logic [NumThreads-1:0] onehot);
    logic [ThreadW-1:0] index;
    index = '0;
    for (int th = 0; th < NumThreads; th++) begin
      if (onehot[th]) begin
        index |= ThreadW'(th);
      end
    end
    return index;
  endfunction

  if (NumThreads < 2) begin : g_thread_check
    $fatal(1, "NumThreads must be at least 2");
  end

  // thread control
  logic [NumThreads-1:0] alloc_q;
  logic [NumThreads-1:0] loaded_q;
  logic [NumThreads-1:0] stepping_q;
  logic [NumThreads-1:0] exhausted_q;
  logic [NumThreads-1:0] closed_q;
  logic [NumThreads-1:0] skipping_q;
  logic [NumThreads-1:0] walking_q;
  logic [NumThreads-1:0] scouting_q;
  logic [NumThreads-1:0][FlightW-1:0] flight_q;

  // thread context
  logic [NumThreads-1:0][SLOT_W-1:0] slot_q;
  logic [NumThreads-1:0][TW-1:0] t_q;
  logic [NumThreads-1:0][FIX_W-1:0] far_q;
  logic [NumThreads-1:0][TW:0] far_less_q;
  logic [NumThreads-1:0][2:0][FIX_W-1:0] org_q;
  logic [NumThreads-1:0][2:0][FIX_W-1:0] dir_q;
  logic [NumThreads-1:0][2:0][BoundW-1:0] bound_q;

  // segment progress
  logic [NumThreads-1:0][CNT_W-1:0] count_q;
  logic [NumThreads-1:0][CNT_W-1:0] len_q;
  logic [NumThreads-1:0][CNT_W-1:0] limit_q;
  logic [NumThreads-1:0] contact_q;
  logic [NumThreads-1:0] prev_occ_q;
  logic [NumThreads-1:0][TW-1:0] end_t_q;
  logic [NumThreads-1:0] end_ended_q;

  // request intake
  logic accept;
  logic [NumThreads-1:0] free_thread;
  logic [RayAddrW-1:0] req_addr;

  assign req_ready_o = !(&alloc_q);
  assign accept = req_valid_i && req_ready_o;
  assign req_addr = req_i.slot[SLOT_W-1:LANE_W];

  assign free_thread = lowest(~alloc_q);

  // ray geometry and resume state
  geom_t geom_rdata;
  resume_t resume_rdata;
  resume_t resume_wdata;
  logic retire;
  logic [NumThreads-1:0] retire_thread;
  logic [SLOT_W-1:0] retire_slot;

  ftb_ram_1r1w #(
      .Depth(RayDepth),
      .Width($bits(geom_t))
  ) u_geom_ram (
      .clk_i  (clk_i),
      .re_i   (accept && !req_i.first),
      .raddr_i(req_addr),
      .rdata_o(geom_rdata),
      .we_i   (accept && req_i.first),
      .waddr_i(req_addr),
      .wdata_i(req_i.geom)
  );

  ftb_ram_1r1w #(
      .Depth(RayDepth),
      .Width($bits(resume_t))
  ) u_resume_ram (
      .clk_i  (clk_i),
      .re_i   (accept && !req_i.first),
      .raddr_i(req_addr),
      .rdata_o(resume_rdata),
      .we_i   (retire),
      .waddr_i(retire_slot[SLOT_W-1:LANE_W]),
      .wdata_i(resume_wdata)
  );

  // geometry select, one cycle after the accept
  logic fetch_valid_q;
  logic [NumThreads-1:0] fetch_thread_q;
  logic [SLOT_W-1:0] fetch_slot_q;
  logic fetch_first_q;
  logic [CNT_W-1:0] fetch_len_q;
  logic [FIX_W-1:0] fetch_t_q;
  geom_t fetch_geom_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_valid_q <= 1'b0;
    end else begin
      fetch_valid_q <= accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      fetch_thread_q <= free_thread;
      fetch_slot_q   <= req_i.slot;
      fetch_first_q  <= req_i.first;
      fetch_len_q    <= req_i.len;
      fetch_t_q      <= req_i.t_start;
      fetch_geom_q   <= req_i.geom;
    end
  end

  // magnitude of the reciprocals, two cycles after the accept
  logic load_valid_q;
  logic [NumThreads-1:0] load_thread_q;
  logic [SLOT_W-1:0] load_slot_q;
  logic [CNT_W-1:0] load_len_q;
  logic [FIX_W-1:0] load_t_q;
  logic load_prev_occ_q;
  logic [2:0][FIX_W-1:0] load_org_q;
  logic [2:0][FIX_W-1:0] load_dir_q;
  logic [2:0] load_parallel_q;
  logic [FIX_W-1:0] load_far_q;
  logic [2:0][INV_W-1:0] load_inv_abs_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_valid_q <= 1'b0;
    end else begin
      load_valid_q <= fetch_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_valid_q) begin
      geom_t geom;
      geom = fetch_first_q ? fetch_geom_q : geom_rdata;
      load_thread_q   <= fetch_thread_q;
      load_slot_q     <= fetch_slot_q;
      load_len_q      <= fetch_len_q;
      load_t_q        <= fetch_t_q;
      load_prev_occ_q <= !fetch_first_q && resume_rdata.prev_occupied;
      load_org_q      <= geom.org;
      load_dir_q      <= geom.dir;
      load_parallel_q <= geom.parallel;
      load_far_q      <= geom.t_far;
      for (int axis = 0; axis < 3; axis++) begin
        load_inv_abs_q[axis] <= geom.inv[axis][INV_W-1] ? -geom.inv[axis] : geom.inv[axis];
      end
    end
  end

  // context write, three cycles after the accept; the bound is the reciprocal less a margin
  // that covers its rounding, so the skip never passes a face
  logic [2:0][BoundW-1:0] load_bound;
  logic [TW:0] load_far_less;

  always_comb begin
    for (int axis = 0; axis < 3; axis++) begin
      logic [BoundW-1:0] magnitude;
      magnitude = BoundW'(load_inv_abs_q[axis]);
      if (load_parallel_q[axis]) begin
        load_bound[axis] = ParallelBound;
      end else begin
        load_bound[axis] = magnitude - (magnitude >> BoundMarginShift) - 1'b1;
      end
    end
  end

  assign load_far_less = (TW + 1)'(load_far_q) - (TW + 1)'(dt_i);

  // step issue
  logic [CreditW-1:0] credit_q;
  logic [NumThreads-1:0] eligible;
  logic [NumThreads-1:0] eligible_after;
  logic [NumThreads-1:0] after_q;
  logic [NumThreads-1:0] step_thread;
  logic issue;
  logic [SLOT_W-1:0] step_slot;
  logic [TW-1:0] step_t;
  logic [FIX_W-1:0] step_far;
  logic [TW:0] step_far_less;
  logic [2:0][FIX_W-1:0] step_org;
  logic [2:0][FIX_W-1:0] step_dir;
  point_tag_t step_tag;

  // a thread runs at most SpecAhead points past what it can still emit, which bounds the
  // points dropped at a segment close without stalling it in sparse cells
  logic [NumThreads-1:0] room;

  for (genvar th = 0; th < NumThreads; th++) begin : g_room
    assign room[th] = (CNT_W + 1)'(flight_q[th]) + (CNT_W + 1)'(count_q[th])
        < (CNT_W + 1)'(limit_q[th]) + (CNT_W + 1)'(SpecAhead);
  end

  // a thread runs ahead only while it walks an occupied coarse cell; after a skip or at the
  // start of a segment it probes one point at a time, so that a point landing in an empty
  // cell wastes no issues behind it
  logic [NumThreads-1:0] idle_flight;

  for (genvar th = 0; th < NumThreads; th++) begin : g_idle_flight
    assign idle_flight[th] = flight_q[th] == '0;
  end

  assign eligible = loaded_q & room & (walking_q | idle_flight) & ~stepping_q & ~exhausted_q
      & ~closed_q & ~skipping_q;

  // round robin, threads above the last one issued go first
  assign eligible_after = eligible & after_q;
  assign step_thread = lowest((eligible_after != '0) ? eligible_after : eligible);
  assign issue = (eligible != '0) && (credit_q != '0);

  always_comb begin
    step_slot     = '0;
    step_t        = '0;
    step_far      = '0;
    step_far_less = '0;
    step_org      = '0;
    step_dir      = '0;
    for (int th = 0; th < NumThreads; th++) begin
      if (step_thread[th]) begin
        step_slot |= slot_q[th];
        step_t |= t_q[th];
        step_far |= far_q[th];
        step_far_less |= far_less_q[th];
        step_org |= org_q[th];
        step_dir |= dir_q[th];
      end
    end
  end

  // a point past t_far is still issued, as the marker that ends the ray
  assign step_tag.thread = encode(step_thread);
  assign step_tag.beyond = step_t > TW'(step_far);
  assign step_tag.last   = $signed({1'b0, step_t}) > $signed(step_far_less);
  assign step_tag.t_next = step_t + TW'(dt_i);

  // step write-back, one cycle after the issue
  logic step_valid_q;
  logic [NumThreads-1:0] step_thread_q;
  logic [TW-1:0] step_t_q;
  logic step_beyond_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_valid_q <= 1'b0;
      after_q <= '0;
    end else begin
      step_valid_q <= issue;
      if (issue) begin
        after_q <= ~((step_thread << 1) - 1'b1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      step_thread_q <= step_thread;
      step_t_q      <= step_tag.t_next;
      step_beyond_q <= step_tag.beyond;
    end
  end

  // sample position
  logic pos_valid;
  logic [SLOT_W-1:0] pos_slot;
  point_tag_t pos_tag;
  logic [FIX_W-1:0] pos_t;
  logic [2:0][FIX_W-1:0] pos_value;

  ftb_marcher_pos #(
      .TagW($bits(point_tag_t))
  ) u_pos (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (issue),
      .in_slot_i  (step_slot),
      .in_tag_i   (step_tag),
      .in_t_i     (step_t[FIX_W-1:0]),
      .in_org_i   (step_org),
      .in_dir_i   (step_dir),
      .out_valid_o(pos_valid),
      .out_slot_o (pos_slot),
      .out_tag_o  (pos_tag),
      .out_t_o    (pos_t),
      .out_pos_o  (pos_value)
  );

  // occupancy read, addressed straight from the clamped position
  logic [2:0][CellW-1:0] look_cell;
  logic [2:0][FineW-1:0] look_fine;
  logic coarse_write;
  logic fine_write;
  logic [AXI_DATA_W-1:0] coarse_rdata;
  logic [AXI_DATA_W-1:0] fine_rdata;

  for (genvar axis = 0; axis < 3; axis++) begin : g_cell
    assign look_cell[axis] = pos_value[axis][FIX_W-1-:CellW];
    assign look_fine[axis] = pos_value[axis][FIX_W-1-CellW-:FineW];
  end

  assign coarse_write = occ_wr_valid_i && !occ_wr_i.fine;
  assign fine_write   = occ_wr_valid_i && occ_wr_i.fine;

  // the scene load writes only while the lane is idle, so reads and writes never meet
  ftb_ram_sp #(
      .Depth(CoarseDepth),
      .Width(AXI_DATA_W)
  ) u_coarse_ram (
      .clk_i  (clk_i),
      .req_i  (coarse_write || pos_valid),
      .we_i   (coarse_write),
      .addr_i (coarse_write ? occ_wr_i.addr[CoarseAddrW-1:0] : look_cell[2]),
      .wdata_i(occ_wr_i.data),
      .rdata_o(coarse_rdata)
  );

  ftb_ram_sp #(
      .Depth(SCENE_FINE_BEATS),
      .Width(AXI_DATA_W)
  ) u_fine_ram (
      .clk_i  (clk_i),
      .req_i  (fine_write || pos_valid),
      .we_i   (fine_write),
      .addr_i (fine_write ? occ_wr_i.addr : {look_cell[2], look_cell[1], look_cell[0][CellW-1:2]}),
      .wdata_i(occ_wr_i.data),
      .rdata_o(fine_rdata)
  );

  // one bit per block of 4^3 coarse cells, kept as the OR of four coarse bits per row
  // written and combined over the four rows of a block when read
  localparam int unsigned BlockDim = COARSE_DIM / 4;
  logic [CoarseDepth-1:0][BlockDim*BlockDim-1:0] row_blocks_q;

  // scene data like the grid itself, so reset leaves it as the last load wrote it
  always_ff @(posedge clk_i) begin
    if (coarse_write) begin
      for (int by = 0; by < BlockDim; by++) begin
        for (int bx = 0; bx < BlockDim; bx++) begin
          logic any;
          any = 1'b0;
          for (int cy = 0; cy < 4; cy++) begin
            any |= |occ_wr_i.data[COARSE_DIM*(4*by+cy)+4*bx+:4];
          end
          row_blocks_q[occ_wr_i.addr[CoarseAddrW-1:0]][BlockDim*by+bx] <= any;
        end
      end
    end
  end

  logic look_block_used;

  always_comb begin
    logic [1:0] bz;
    logic [3:0] bxy;
    bz = look_cell[2][CellW-1:2];
    bxy = {look_cell[1][CellW-1:2], look_cell[0][CellW-1:2]};
    look_block_used = row_blocks_q[{bz, 2'd0}][bxy] || row_blocks_q[{bz, 2'd1}][bxy]
        || row_blocks_q[{bz, 2'd2}][bxy] || row_blocks_q[{bz, 2'd3}][bxy];
  end

  // occupancy select
  logic test_valid_q;
  logic [SLOT_W-1:0] test_slot_q;
  point_tag_t test_tag_q;
  logic [FIX_W-1:0] test_t_q;
  logic [2:0][FIX_W-1:0] test_pos_q;
  logic test_dead_q;
  logic test_block_empty_q;
  logic [1:0][CellW-1:0] test_cell_q;
  logic [2:0][FineW-1:0] test_fine_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      test_valid_q <= 1'b0;
    end else begin
      test_valid_q <= pos_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    test_slot_q <= pos_slot;
    test_tag_q  <= pos_tag;
    test_t_q    <= pos_t;
    test_pos_q  <= pos_value;
    test_dead_q <= slot_dead_i[pos_slot];
    test_block_empty_q <= !look_block_used;
    test_cell_q <= look_cell[1:0];
    test_fine_q <= look_fine;
  end

  logic [WordW-1:0] fine_word;
  logic coarse_bit;
  logic fine_bit;

  assign coarse_bit = coarse_rdata[{test_cell_q[1], test_cell_q[0]}];
  assign fine_word  = fine_rdata[test_cell_q[0][1:0]*WordW+:WordW];
  assign fine_bit   = fine_word[{test_fine_q[2], test_fine_q[1], test_fine_q[0]}];

  // decision stage
  logic dec_valid_q;
  logic [SLOT_W-1:0] dec_slot_q;
  point_tag_t dec_tag_q;
  logic [FIX_W-1:0] dec_t_q;
  logic [2:0][FIX_W-1:0] dec_pos_q;
  logic dec_dead_q;
  logic dec_occupied_q;
  logic dec_empty_q;
  logic dec_block_empty_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_valid_q <= 1'b0;
    end else begin
      dec_valid_q <= test_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    dec_slot_q        <= test_slot_q;
    dec_tag_q         <= test_tag_q;
    dec_t_q           <= test_t_q;
    dec_pos_q         <= test_pos_q;
    dec_dead_q        <= test_dead_q;
    dec_occupied_q    <= coarse_bit && fine_bit;
    dec_empty_q       <= !coarse_bit || (fine_word == '0);
    dec_block_empty_q <= test_block_empty_q;
  end

  logic [NumThreads-1:0] dec_thread;
  logic dec_live;
  logic [CNT_W-1:0] dec_count;
  logic [CNT_W-1:0] dec_len;
  logic [CNT_W-1:0] dec_limit;
  logic dec_contact_seen;
  logic dec_prev_occ;
  logic dec_scouting;
  logic dec_found;
  logic dec_is_contact;
  logic [CNT_W:0] dec_contact_limit;
  logic [CNT_W-1:0] dec_new_limit;
  logic dec_emit;
  logic dec_full;
  logic dec_close;
  logic dec_skip;
  logic [2:0][BoundW-1:0] dec_bound;
  logic [2:0] dec_negative;

  always_comb begin
    dec_thread = '0;
    dec_thread[dec_tag_q.thread] = dec_valid_q;
  end

  always_comb begin
    dec_count        = '0;
    dec_len          = '0;
    dec_limit        = '0;
    dec_contact_seen = 1'b0;
    dec_prev_occ     = 1'b0;
    dec_scouting     = 1'b0;
    dec_live         = 1'b0;
    dec_bound        = '0;
    dec_negative     = '0;
    for (int th = 0; th < NumThreads; th++) begin
      if (dec_thread[th]) begin
        dec_count |= count_q[th];
        dec_len |= len_q[th];
        dec_limit |= limit_q[th];
        dec_contact_seen |= contact_q[th];
        dec_prev_occ |= prev_occ_q[th];
        dec_scouting |= scouting_q[th];
        dec_live |= !closed_q[th] && !skipping_q[th];
        dec_bound |= bound_q[th];
        for (int axis = 0; axis < 3; axis++) begin
          dec_negative[axis] |= dir_q[th][axis][FIX_W-1];
        end
      end
    end
  end

  // only the first contact sample of a segment shortens it; a full segment goes on looking for
  // the ray's next occupied point, which becomes the resume point, so that a ray with none
  // left reports ended now instead of in a segment of its own
  assign dec_emit = dec_live && !dec_dead_q && !dec_tag_q.beyond && dec_occupied_q && !dec_scouting;
  assign dec_found = dec_live && !dec_dead_q && !dec_tag_q.beyond && dec_occupied_q && dec_scouting;
  assign dec_is_contact = !dec_prev_occ;
  assign dec_contact_limit = (CNT_W + 1)'(dec_count) + (CNT_W + 1)'(contact_i);

  always_comb begin
    dec_new_limit = dec_limit;
    if (dec_is_contact && !dec_contact_seen && (contact_i != '0)
        && (dec_contact_limit < (CNT_W + 1)'(dec_limit))) begin
      dec_new_limit = CNT_W'(dec_contact_limit);
    end
  end

  assign dec_full = dec_emit && ((dec_count + 1'b1) == dec_new_limit);
  assign dec_close = dec_live && (dec_dead_q || dec_tag_q.beyond || (dec_full && dec_tag_q.last)
      || dec_found);
  assign dec_skip = dec_live && !dec_dead_q && !dec_tag_q.beyond && dec_empty_q;

  // empty coarse cell skip
  logic skip_valid;
  logic [ThreadW-1:0] skip_thread;
  logic [TW-1:0] skip_t;

  ftb_marcher_skip #(
      .TagW    (ThreadW),
      .RecipW  (RecipW),
      .RecipExp(RecipExp)
  ) u_skip (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .dt_i         (dt_i),
      .recip_i      (recip_i),
      .in_valid_i   (dec_skip),
      .in_tag_i     (dec_tag_q.thread),
      .in_t_i       (TW'(dec_t_q)),
      .in_negative_i(dec_negative),
      .in_wide_i    (dec_block_empty_q),
      .in_pos_i     (dec_pos_q),
      .in_bound_i   (dec_bound),
      .out_valid_o  (skip_valid),
      .out_tag_o    (skip_thread),
      .out_t_o      (skip_t)
  );

  // samples into the queue
  logic queue_ready;
  logic queue_pop;
  queue_entry_t queue_in;
  queue_entry_t queue_out;

  always_comb begin
    queue_in.slot = dec_slot_q;
    queue_in.idx  = dec_count[IDX_W-1:0];
    queue_in.pos  = dec_pos_q;
    queue_in.t    = dec_t_q;
  end

  ftb_fifo #(
      .Width($bits(queue_entry_t)),
      .Depth(QueueDepth)
  ) u_sample_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (dec_emit),
      .in_ready_o (queue_ready),
      .in_i       (queue_in),
      .out_valid_o(sample_valid_o),
      .out_ready_i(sample_ready_i),
      .out_o      (queue_out),
      .count_o    ()
  );

  assign queue_pop = sample_valid_o && sample_ready_i;

  // a credit is held from the issue of a point until it leaves the queue or is dropped
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= CreditW'(QueueDepth);
    end else begin
      credit_q <= credit_q - CreditW'(issue) + CreditW'(queue_pop)
          + CreditW'(dec_valid_q && !dec_emit);
    end
  end

  always_comb begin
    sample_o.slot  = queue_out.slot;
    sample_o.idx   = queue_out.idx;
    sample_o.pos   = queue_out.pos;
    sample_o.t     = queue_out.t;
    sample_o.delta = dt_i;
  end

  // retirement, once every point of the thread has passed the decision
  logic [NumThreads-1:0] finished;
  logic seg_fifo_ready;
  logic [SegCountW-1:0] unused_seg_count;
  seg_end_t retire_seg_end;
  logic [TW-1:0] retire_t;
  logic [CNT_W-1:0] retire_count;
  logic retire_ended;
  logic retire_contact;
  logic retire_prev_occ;

  for (genvar th = 0; th < NumThreads; th++) begin : g_finished
    assign finished[th] = closed_q[th] && (flight_q[th] == '0) && !stepping_q[th];
  end

  assign retire_thread = lowest(finished);
  assign retire = (finished != '0) && seg_fifo_ready;

  always_comb begin
    retire_slot     = '0;
    retire_t        = '0;
    retire_count    = '0;
    retire_ended    = 1'b0;
    retire_contact  = 1'b0;
    retire_prev_occ = 1'b0;
    for (int th = 0; th < NumThreads; th++) begin
      if (retire_thread[th]) begin
        retire_slot |= slot_q[th];
        retire_t |= end_t_q[th];
        retire_count |= count_q[th];
        retire_ended |= end_ended_q[th];
        retire_contact |= contact_q[th];
        retire_prev_occ |= prev_occ_q[th];
      end
    end
  end

  always_comb begin
    resume_wdata.prev_occupied = retire_prev_occ;
    resume_wdata.t = retire_t[FIX_W] ? TMax : retire_t[FIX_W-1:0];
    retire_seg_end.slot = retire_slot;
    retire_seg_end.count = retire_count;
    retire_seg_end.next_t = resume_wdata.t;
    retire_seg_end.ended = retire_ended || (retire_count == '0);
    retire_seg_end.contact = retire_contact;
  end

  // the resume write lands in the retire cycle, the end leaves the fifo a cycle later
  ftb_fifo #(
      .Width($bits(seg_end_t)),
      .Depth(SegEndDepth)
  ) u_seg_end_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (retire),
      .in_ready_o (seg_fifo_ready),
      .in_i       (retire_seg_end),
      .out_valid_o(seg_end_valid_o),
      .out_ready_i(seg_end_ready_i),
      .out_o      (seg_end_o),
      .count_o    (unused_seg_count)
  );

  // thread state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q     <= '0;
      loaded_q    <= '0;
      stepping_q  <= '0;
      exhausted_q <= '0;
      closed_q    <= '0;
      skipping_q  <= '0;
      walking_q   <= '0;
      scouting_q  <= '0;
      flight_q    <= '0;
    end else begin
      for (int th = 0; th < NumThreads; th++) begin
        flight_q[th] <= flight_q[th] + FlightW'(issue && step_thread[th])
            - FlightW'(dec_thread[th]);
        if (accept && free_thread[th]) begin
          alloc_q[th] <= 1'b1;
        end
        if (load_valid_q && load_thread_q[th]) begin
          loaded_q[th]    <= 1'b1;
          exhausted_q[th] <= 1'b0;
          closed_q[th]    <= 1'b0;
          walking_q[th]   <= 1'b0;
          scouting_q[th]  <= 1'b0;
        end
        if (dec_thread[th] && dec_full && !dec_tag_q.last) begin
          scouting_q[th] <= 1'b1;
        end
        if (dec_thread[th] && dec_live && !dec_dead_q && !dec_tag_q.beyond && !dec_empty_q) begin
          walking_q[th] <= 1'b1;
        end
        if (issue && step_thread[th]) begin
          stepping_q[th] <= 1'b1;
        end
        if (step_valid_q && step_thread_q[th]) begin
          stepping_q[th] <= 1'b0;
          if (step_beyond_q) begin
            exhausted_q[th] <= 1'b1;
          end
        end
        if (dec_skip && dec_thread[th]) begin
          skipping_q[th] <= 1'b1;
          walking_q[th]  <= 1'b0;
        end
        if (skip_valid && (skip_thread == ThreadW'(th))) begin
          skipping_q[th]  <= 1'b0;
          exhausted_q[th] <= 1'b0;
        end
        if (dec_close && dec_thread[th]) begin
          closed_q[th] <= 1'b1;
        end
        if (retire && retire_thread[th]) begin
          alloc_q[th]  <= 1'b0;
          loaded_q[th] <= 1'b0;
          closed_q[th] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int th = 0; th < NumThreads; th++) begin
      if (load_valid_q && load_thread_q[th]) begin
        slot_q[th]      <= load_slot_q;
        t_q[th]         <= TW'(load_t_q);
        far_q[th]       <= load_far_q;
        far_less_q[th]  <= load_far_less;
        org_q[th]       <= load_org_q;
        dir_q[th]       <= load_dir_q;
        bound_q[th]     <= load_bound;
        count_q[th]     <= '0;
        len_q[th]       <= load_len_q;
        limit_q[th]     <= load_len_q;
        contact_q[th]   <= 1'b0;
        prev_occ_q[th]  <= load_prev_occ_q;
        end_t_q[th]     <= TW'(load_t_q);
        end_ended_q[th] <= 1'b0;
      end
      if (step_valid_q && step_thread_q[th]) begin
        t_q[th] <= step_t_q;
      end
      if (skip_valid && (skip_thread == ThreadW'(th))) begin
        t_q[th] <= skip_t;
      end
      if (dec_thread[th] && dec_live && !dec_dead_q && !dec_tag_q.beyond && !dec_found) begin
        prev_occ_q[th] <= dec_occupied_q;
        if (dec_emit) begin
          limit_q[th] <= dec_new_limit;
          count_q[th] <= count_q[th] + 1'b1;
          if (dec_is_contact) begin
            contact_q[th] <= 1'b1;
          end
        end
      end
      if (dec_close && dec_thread[th]) begin
        end_t_q[th]     <= (dec_tag_q.beyond || dec_found) ? TW'(dec_t_q) : dec_tag_q.t_next;
        end_ended_q[th] <= dec_tag_q.beyond || dec_full;
      end
    end
  end

  assign busy_o = (|alloc_q) || (credit_q != CreditW'(QueueDepth)) || seg_end_valid_o;

  // lane counters
  lane_perf_t perf_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perf_q <= '{cycle: LANE_CYCLE_NO_THREAD, points: '0, skips: '0};
    end else begin
      perf_q.points <= LANE_EVENT_W'(issue);
      perf_q.skips  <= LANE_EVENT_W'(dec_skip);
      if (issue || dec_skip) begin
        perf_q.cycle <= LANE_CYCLE_ISSUE;
      end else if (eligible != '0) begin
        perf_q.cycle <= LANE_CYCLE_CREDIT;
      end else if (alloc_q != '0) begin
        perf_q.cycle <= LANE_CYCLE_NO_ELIGIBLE;
      end else begin
        perf_q.cycle <= LANE_CYCLE_NO_THREAD;
      end
    end
  end

  assign perf_o = perf_q;

`ifndef FTB_NO_ASSERT
  logic [RayDepth-1:0] in_flight_q;

  // one segment per slot, from request to segment end
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else begin
      if (seg_end_valid_o && seg_end_ready_i) begin
        in_flight_q[seg_end_o.slot[SLOT_W-1:LANE_W]] <= 1'b0;
      end
      if (accept) begin
        in_flight_q[req_addr] <= 1'b1;
      end
    end
  end

  `FTB_ASSERT(req_lane, req_valid_i |-> (32'(req_i.slot[LANE_W-1:0]) == Lane))
  `FTB_ASSERT(req_len_range, req_valid_i |-> (req_i.len != '0) && (32'(req_i.len) <= SEG_MAX))
  `FTB_ASSERT(req_one_per_slot, accept |-> !in_flight_q[req_addr])
  `FTB_ASSERT(req_resume_match, fetch_valid_q && !fetch_first_q |-> resume_rdata.t == fetch_t_q)
  `FTB_ASSERT(thread_loaded_allocated, (loaded_q & ~alloc_q) == '0)
  `FTB_ASSERT(thread_one_stepping, $countones(stepping_q) <= 1)
  `FTB_ASSERT(thread_load_free, load_valid_q |-> ((load_thread_q & alloc_q & ~loaded_q) != '0))
  `FTB_ASSERT(thread_dec_loaded, dec_valid_q |-> ((dec_thread & loaded_q) != '0))
  `FTB_ASSERT(skip_thread_waiting, skip_valid |-> skipping_q[skip_thread])
  `FTB_ASSERT(skip_no_point, skip_valid |-> flight_q[skip_thread] == '0)
  `FTB_ASSERT(count_bound, dec_emit |-> dec_count < dec_limit)
  `FTB_ASSERT(limit_bound, dec_valid_q |-> dec_limit <= dec_len)
  `FTB_ASSERT(credit_bound, 32'(credit_q) <= QueueDepth)
  `FTB_ASSERT(queue_no_overflow, dec_emit |-> queue_ready)
  `FTB_ASSERT(seg_end_after_resume, retire |-> seg_fifo_ready)
  `FTB_ASSERT_HS(req_stable, req_valid_i, req_ready_o, req_i)
  `FTB_ASSERT_HS(seg_end_stable, seg_end_valid_o, seg_end_ready_i, seg_end_o)
  `FTB_ASSERT_HS(sample_stable, sample_valid_o, sample_ready_i, sample_o)
  `FTB_ASSERT_KNOWN(req_ready_known, req_ready_o)
  `FTB_ASSERT_KNOWN(seg_end_valid_known, seg_end_valid_o)
  `FTB_ASSERT_KNOWN(sample_valid_known, sample_valid_o)
  `FTB_ASSERT(seg_end_known, seg_end_valid_o |-> !$isunknown(seg_end_o))
  `FTB_ASSERT(occ_write_idle, occ_wr_valid_i |-> !busy_o && !req_valid_i)
  `FTB_COVER(all_threads_busy, &alloc_q)
  `FTB_COVER(credit_empty, (credit_q == '0) && (|eligible))
  `FTB_COVER(retire_blocked, (|finished) && !seg_fifo_ready)
  `FTB_COVER(skip_taken, dec_skip)
  `FTB_COVER(dead_close, dec_close && dec_dead_q)
  `FTB_COVER(scout_found, dec_found)
  `FTB_ASSERT(scout_full, dec_valid_q && dec_scouting |-> dec_count == dec_limit)
`endif

endmodule
