`include "ftb_assert.svh"

module ftb_marcher_walk
  import ftb_pkg::*;
  import ftb_marcher_pkg::*;
#(
    parameter  int unsigned NumThreads = 16,
    parameter  int unsigned QueueDepth = 16,
    parameter  int unsigned RecipW     = 27,
    parameter  int unsigned RecipExp   = 26,
    localparam int unsigned TW         = FIX_W + 1,
    localparam int unsigned BoundW     = 29,
    localparam int unsigned CreditW    = $clog2(QueueDepth + 1)
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [    FIX_W-1:0] dt_i,
    input logic [   RecipW-1:0] recip_i,
    input logic [          3:0] contact_i,
    input logic [ PROP_P_W-1:0] prop_p_i,
    input logic [NUM_SLOTS-1:0] slot_dead_i,

    input logic    occ_wr_valid_i,
    input occ_wr_t occ_wr_i,

    output logic [NumThreads-1:0] free_o,
    input  logic                  alloc_i,

    input logic                                        load_valid_i,
    input logic         [  NumThreads-1:0]             load_thread_i,
    input logic         [      SLOT_W-1:0]             load_slot_i,
    input logic         [       CNT_W-1:0]             load_len_i,
    input logic         [       FIX_W-1:0]             load_t_i,
    input logic                                        load_prev_occ_i,
    input logic         [             2:0][ FIX_W-1:0] load_org_i,
    input logic         [             2:0][ FIX_W-1:0] load_dir_i,
    input logic         [             2:0][BoundW-1:0] load_bound_i,
    input logic         [       FIX_W-1:0]             load_far_i,
    input logic         [            TW:0]             load_far_less_i,
    input logic                                        load_proposal_i,
    input logic                                        load_main_i,
    input interval_t                                   load_walk_i,
    input logic         [      SEEN_W-1:0]             load_seen_i,
    input logic         [GRID_PHASE_W-1:0]             load_anchor_i,
    input prop_counts_t                                load_codes_i,

    output logic                   retire_valid_o,
    input  logic                   retire_ready_i,
    output logic      [SLOT_W-1:0] retire_slot_o,
    output logic      [    TW-1:0] retire_t_o,
    output logic      [ CNT_W-1:0] retire_count_o,
    output logic                   retire_ended_o,
    output logic                   retire_contact_o,
    output logic                   retire_prev_occ_o,
    output logic                   retire_proposal_o,
    output logic                   retire_main_o,
    output logic                   retire_done_o,
    output interval_t              retire_walk_o,
    output cursor_t                retire_cursor_o,

    output logic    sample_valid_o,
    input  logic    sample_ready_i,
    output sample_t sample_o,

    output logic busy_o,
    output logic perf_point_o,
    output logic perf_skip_o,
    output logic perf_credit_o,
    output logic perf_held_o
);

  localparam int unsigned ThreadW = (NumThreads > 1) ? $clog2(NumThreads) : 1;
  localparam int unsigned PipeDepth = 7;
  localparam int unsigned FlightW = $clog2(PipeDepth + 2);
  localparam int unsigned SpecAhead = 2;

  typedef struct packed {
    logic [ThreadW-1:0]      thread;
    logic                    beyond;
    logic                    last;
    logic [TW-1:0]           t_next;
    logic [GRID_PHASE_W-1:0] phase;
    logic                    enter;
    logic                    gap;
  } point_tag_t;

  typedef struct packed {
    logic [SLOT_W-1:0]     slot;
    logic [IDX_W-1:0]      idx;
    logic                  head;
    logic [PROP_P_W-1:0]   shift;
    logic [2:0][FIX_W-1:0] pos;
    logic [FIX_W-1:0]      t;
  } queue_entry_t;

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
  logic [NumThreads-1:0] jumping_q;
  logic [NumThreads-1:0][FlightW-1:0] flight_q;

  // thread context
  logic [NumThreads-1:0][SLOT_W-1:0] slot_q;
  logic [NumThreads-1:0][TW-1:0] t_q;
  logic [NumThreads-1:0][FIX_W-1:0] far_q;
  logic [NumThreads-1:0][TW:0] far_less_q;
  logic [NumThreads-1:0][TW-1:0] t_next_q;
  logic [NumThreads-1:0] beyond_q;
  logic [NumThreads-1:0] last_q;
  logic [NumThreads-1:0][2:0][FIX_W-1:0] org_q;
  logic [NumThreads-1:0][2:0][FIX_W-1:0] dir_q;
  logic [NumThreads-1:0][2:0][BoundW-1:0] bound_q;

  // proposal intervals
  logic [NumThreads-1:0] proposal_q;
  logic [NumThreads-1:0] main_q;
  logic [NumThreads-1:0][GRID_PHASE_W-1:0] phase_q;
  logic [NumThreads-1:0] enter_q;
  logic [NumThreads-1:0] gap_q;
  logic [NumThreads-1:0] anchored_q;
  logic [NumThreads-1:0] prev_iv_q;
  logic [NumThreads-1:0][SEEN_W-1:0] seen_q;
  logic [NumThreads-1:0][GRID_PHASE_W-1:0] anchor_q;
  prop_counts_t [NumThreads-1:0] codes_q;
  logic [NumThreads-1:0][GRID_PHASE_W-1:0] skip_phase_q;

  // main pass start
  logic [NumThreads-1:0][FIX_W-1:0] first_t_q;
  interval_t [NumThreads-1:0] first_walk_q;

  // segment progress
  logic [NumThreads-1:0][CNT_W-1:0] count_q;
  logic [NumThreads-1:0][CNT_W-1:0] len_q;
  logic [NumThreads-1:0][CNT_W-1:0] limit_q;
  logic [NumThreads-1:0] contact_q;
  logic [NumThreads-1:0] prev_occ_q;
  logic [NumThreads-1:0][TW-1:0] end_t_q;
  logic [NumThreads-1:0] end_ended_q;
  logic [NumThreads-1:0] end_done_q;
  logic [NumThreads-1:0][GRID_PHASE_W-1:0] end_phase_q;
  logic [NumThreads-1:0] end_enter_q;
  logic [NumThreads-1:0] end_gap_q;

  // interval size
  logic [GRID_PHASE_W-1:0] iv_mask;

  assign iv_mask = GRID_PHASE_W'((1 << prop_p_i) - 1);

  // allocation
  logic [NumThreads-1:0] free_thread;

  assign free_thread = lowest(~alloc_q);
  assign free_o = free_thread;

  // retirement
  logic retire;
  logic [NumThreads-1:0] retire_thread;

  // step issue
  logic [CreditW-1:0] credit_q;
  logic [NumThreads-1:0] eligible;
  logic [NumThreads-1:0] eligible_after;
  logic [NumThreads-1:0] after_q;
  logic [NumThreads-1:0] step_thread;
  logic issue;
  logic [SLOT_W-1:0] step_slot;
  logic [TW-1:0] step_t;
  logic [TW-1:0] step_t_next;
  logic step_beyond;
  logic step_last;
  logic [GRID_PHASE_W-1:0] step_phase;
  logic step_enter;
  logic step_gap;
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
      & ~closed_q & ~skipping_q & ~jumping_q;

  // round robin, threads above the last one issued go first
  assign eligible_after = eligible & after_q;
  assign step_thread = lowest((eligible_after != '0) ? eligible_after : eligible);
  assign issue = (eligible != '0) && (credit_q != '0);

  always_comb begin
    step_slot     = '0;
    step_t        = '0;
    step_t_next   = '0;
    step_beyond   = 1'b0;
    step_last     = 1'b0;
    step_phase    = '0;
    step_enter    = 1'b0;
    step_gap      = 1'b0;
    step_far      = '0;
    step_far_less = '0;
    step_org      = '0;
    step_dir      = '0;
    for (int th = 0; th < NumThreads; th++) begin
      if (step_thread[th]) begin
        step_slot |= slot_q[th];
        step_t |= t_q[th];
        step_t_next |= t_next_q[th];
        step_beyond |= beyond_q[th];
        step_last |= last_q[th];
        step_phase |= phase_q[th];
        step_enter |= enter_q[th];
        step_gap |= gap_q[th];
        step_far |= far_q[th];
        step_far_less |= far_less_q[th];
        step_org |= org_q[th];
        step_dir |= dir_q[th];
      end
    end
  end

  // a point past t_far is still issued, as the marker that ends the ray
  assign step_tag.thread = encode(step_thread);
  assign step_tag.beyond = step_beyond;
  assign step_tag.last   = step_last;
  assign step_tag.t_next = step_t_next;
  assign step_tag.phase  = step_phase;
  assign step_tag.enter  = step_enter;
  assign step_tag.gap    = step_gap;

  // step write-back, one cycle after the issue
  logic step_valid_q;
  logic [NumThreads-1:0] step_thread_q;
  logic [TW-1:0] step_t_q;
  logic step_beyond_q;
  logic [GRID_PHASE_W-1:0] step_phase_q;
  logic [FIX_W-1:0] step_far_q;
  logic [TW:0] step_far_less_q;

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
      step_thread_q   <= step_thread;
      step_t_q        <= step_tag.t_next;
      step_beyond_q   <= step_tag.beyond;
      step_phase_q    <= step_tag.phase + 1'b1;
      step_far_q      <= step_far;
      step_far_less_q <= step_far_less;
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

  // occupancy lookup
  logic look_occupied;
  logic look_cell_empty;
  logic look_block_empty;

  ftb_marcher_occ u_occ (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .occ_wr_valid_i(occ_wr_valid_i),
      .occ_wr_i      (occ_wr_i),
      .look_valid_i  (pos_valid),
      .look_pos_i    (pos_value),
      .occupied_o    (look_occupied),
      .cell_empty_o  (look_cell_empty),
      .block_empty_o (look_block_empty)
  );

  // occupancy select
  logic test_valid_q;
  logic [SLOT_W-1:0] test_slot_q;
  point_tag_t test_tag_q;
  logic [FIX_W-1:0] test_t_q;
  logic [2:0][FIX_W-1:0] test_pos_q;
  logic test_dead_q;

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
  end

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
    dec_occupied_q    <= look_occupied;
    dec_empty_q       <= look_cell_empty;
    dec_block_empty_q <= look_block_empty;
  end

  logic [NumThreads-1:0] dec_thread;
  logic dec_live;
  logic [CNT_W-1:0] dec_count;
  logic [CNT_W-1:0] dec_len;
  logic [CNT_W-1:0] dec_limit;
  logic dec_contact_seen;
  logic dec_prev_occ;
  logic dec_scouting;
  logic dec_proposal;
  logic dec_main;
  logic dec_anchored;
  logic dec_prev_iv;
  logic dec_jumping;
  logic [FlightW-1:0] dec_flight;
  logic [SEEN_W-1:0] dec_seen;
  logic [GRID_PHASE_W-1:0] dec_anchor;
  prop_counts_t dec_codes;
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
    dec_proposal     = 1'b0;
    dec_main         = 1'b0;
    dec_anchored     = 1'b0;
    dec_prev_iv      = 1'b0;
    dec_jumping      = 1'b0;
    dec_flight       = '0;
    dec_seen         = '0;
    dec_anchor       = '0;
    dec_codes        = '0;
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
        dec_proposal |= proposal_q[th];
        dec_main |= main_q[th];
        dec_anchored |= anchored_q[th];
        dec_prev_iv |= prev_iv_q[th];
        dec_jumping |= jumping_q[th];
        dec_flight |= flight_q[th];
        dec_seen |= seen_q[th];
        dec_anchor |= anchor_q[th];
        dec_codes |= codes_q[th];
        dec_bound |= bound_q[th];
        for (int axis = 0; axis < 3; axis++) begin
          dec_negative[axis] |= dir_q[th][axis][FIX_W-1];
        end
      end
    end
  end

  // interval of the point
  logic dec_walked;
  logic [GRID_PHASE_W-1:0] dec_phase;
  logic dec_iv_anchored;
  logic dec_iv_prev;
  logic dec_is_anchor;

  assign dec_walked = dec_live && !dec_dead_q && !dec_tag_q.beyond;
  assign dec_phase = dec_tag_q.phase & iv_mask;
  assign dec_iv_prev = dec_tag_q.enter ? (dec_anchored && !dec_tag_q.gap) : dec_prev_iv;
  assign dec_iv_anchored = dec_occupied_q || (dec_anchored && !dec_tag_q.enter);
  assign dec_is_anchor = dec_walked && dec_occupied_q && (dec_tag_q.enter || !dec_anchored);

  // main pass points
  logic [SEEN_W-1:0] dec_seen_new;
  logic [GRID_PHASE_W-1:0] dec_anchor_new;
  prop_count_t dec_code;
  logic [PROP_P_W-1:0] dec_shift;
  logic [GRID_PHASE_W-1:0] dec_step_mask;
  logic [GRID_PHASE_W-1:0] dec_last_point;
  logic dec_later;
  logic dec_candidate;
  logic dec_more_here;
  logic dec_left;
  logic dec_main_done;

  assign dec_seen_new   = dec_seen + SEEN_W'(dec_is_anchor);
  assign dec_anchor_new = dec_is_anchor ? dec_phase : dec_anchor;

  always_comb begin
    dec_code = '0;
    for (int index = 0; index < SEG_MAX; index++) begin
      if (dec_seen_new == SEEN_W'(index + 1)) begin
        dec_code = dec_codes[index];
      end
    end
    if (!dec_iv_anchored) begin
      dec_code = '0;
    end
  end

  always_comb begin
    dec_later = 1'b0;
    for (int index = 0; index < SEG_MAX; index++) begin
      if ((SEEN_W'(index) >= dec_seen_new) && (dec_codes[index] != '0)) begin
        dec_later = 1'b1;
      end
    end
  end

  assign dec_shift = PROP_P_W'(prop_p_i + 1'b1 - PROP_P_W'(dec_code));
  assign dec_step_mask = GRID_PHASE_W'((1 << dec_shift) - 1);
  assign dec_last_point = (dec_anchor_new & dec_step_mask) | (iv_mask & ~dec_step_mask);
  assign dec_candidate = (dec_code != '0) && (((dec_phase ^ dec_anchor_new) & dec_step_mask) == '0);
  assign dec_more_here = (dec_code != '0) && (dec_last_point > dec_phase);
  assign dec_left = dec_later || dec_more_here;

  // a full main segment with no later count walks on to its interval's next point, because done
  // depends on whether that point lies before t_far
  logic dec_full_wait;

  assign dec_full_wait = dec_main && !dec_later && dec_more_here && !dec_tag_q.last;

  // only the first contact sample of a segment shortens it, and never in a proposal segment. A
  // full segment goes on to the ray's next occupied point or interval, which becomes the resume
  // point, so that a ray with none left reports ended now instead of in a segment of its own.
  always_comb begin
    logic takes;
    if (dec_main) begin
      takes = dec_candidate && dec_occupied_q;
    end else if (dec_proposal) begin
      takes = dec_is_anchor;
    end else begin
      takes = dec_occupied_q;
    end
    dec_emit = dec_walked && takes && !dec_scouting;
    if (dec_main) begin
      dec_found = dec_walked && dec_scouting && dec_candidate;
    end else begin
      dec_found = dec_walked && dec_scouting && takes;
    end
  end

  always_comb begin
    if (dec_main) begin
      dec_is_contact = dec_is_anchor && (dec_code != '0) && !dec_iv_prev;
    end else if (dec_proposal) begin
      dec_is_contact = !dec_iv_prev;
    end else begin
      dec_is_contact = !dec_prev_occ;
    end
  end

  assign dec_contact_limit = (CNT_W + 1)'(dec_count) + (CNT_W + 1)'(contact_i);

  always_comb begin
    dec_new_limit = dec_limit;
    if (dec_is_contact && !dec_contact_seen && (contact_i != '0) && !dec_proposal
        && (dec_contact_limit < (CNT_W + 1)'(dec_limit))) begin
      dec_new_limit = CNT_W'(dec_contact_limit);
    end
  end

  assign dec_full = dec_emit && ((dec_count + 1'b1) == dec_new_limit);

  logic dec_close_full;
  logic dec_none_left;

  assign dec_close_full = dec_main ? !dec_full_wait : dec_tag_q.last;
  assign dec_none_left  = dec_main && dec_walked && !dec_found && !dec_left;

  always_comb begin
    dec_close = dec_live && (dec_dead_q || dec_tag_q.beyond || (dec_full && dec_close_full)
        || dec_found || dec_none_left);
    if (dec_tag_q.beyond || dec_none_left) begin
      dec_main_done = 1'b1;
    end else if (dec_full && dec_close_full) begin
      dec_main_done = !dec_later && (!dec_more_here || dec_tag_q.last);
    end else begin
      dec_main_done = 1'b0;
    end
  end

  // a closing point starts no skip, whose landing would reach the thread's next segment. A full
  // main segment takes no skip, which could pass the point that decides done unseen.
  assign dec_skip = dec_walked && dec_empty_q && !dec_close && !(dec_main && dec_scouting)
      && !dec_jumping;

  // once a point of an interval has been tested as its anchor or as a main point, the thread
  // goes on at the next point to test, the next main point or the next interval's first point.
  // Its points already issued up to there are decided as usual and take nothing.
  logic [3:0] dec_jump_span;
  logic dec_jump_point;
  logic [FlightW:0] dec_ahead;
  logic dec_jump;

  always_comb begin
    logic [3:0] to_end;
    logic [3:0] stride;
    to_end = 4'(iv_mask) + 4'd1 - 4'(dec_phase);
    stride = (dec_main && (dec_code != '0)) ? 4'(1 << dec_shift) : to_end;
    dec_jump_span = (stride < to_end) ? stride : to_end;
  end

  assign dec_jump_point = dec_proposal ? dec_is_anchor
      : (dec_main && (dec_is_anchor || (dec_walked && dec_candidate)));
  assign dec_ahead = (FlightW + 1)'(dec_flight) + (FlightW + 1)'(issue && |(step_thread & dec_thread));
  assign dec_jump = dec_jump_point && !dec_close && !dec_skip && !dec_jumping
      && ((FlightW + 1)'(dec_jump_span) > dec_ahead);

  // empty coarse cell skip
  logic skip_valid;
  logic [ThreadW-1:0] skip_thread;
  logic [TW-1:0] skip_t;
  logic [3:0] skip_count;
  logic skip_long;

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
      .out_t_o      (skip_t),
      .out_count_o  (skip_count),
      .out_long_o   (skip_long)
  );

  // samples into the queue
  logic queue_ready;
  logic queue_pop;
  queue_entry_t queue_in;
  queue_entry_t queue_head;
  logic [CreditW-1:0] queue_count;

  always_comb begin
    queue_in.slot  = dec_slot_q;
    queue_in.idx   = dec_count[IDX_W-1:0];
    queue_in.head  = dec_proposal;
    queue_in.shift = dec_proposal ? prop_p_i : (dec_main ? dec_shift : '0);
    queue_in.pos   = dec_pos_q;
    queue_in.t     = dec_t_q;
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
      .out_o      (queue_head),
      .count_o    (queue_count)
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

  // sample delta
  logic [FIX_W+PROP_P_MAX-1:0] queue_delta;

  assign queue_delta = (FIX_W + PROP_P_MAX)'(dt_i) << queue_head.shift;

  always_comb begin
    sample_o.slot  = queue_head.slot;
    sample_o.idx   = queue_head.idx;
    sample_o.head  = queue_head.head;
    sample_o.pos   = queue_head.pos;
    sample_o.t     = queue_head.t;
    sample_o.delta = (queue_delta[FIX_W+PROP_P_MAX-1:FIX_W] != '0) ? '1 : queue_delta[FIX_W-1:0];
  end

  // retirement, once every point of the thread has passed the decision
  logic [NumThreads-1:0] finished;

  for (genvar th = 0; th < NumThreads; th++) begin : g_finished
    assign finished[th] = closed_q[th] && (flight_q[th] == '0) && !stepping_q[th] && !jumping_q[th];
  end

  assign retire_thread = lowest(finished);
  assign retire_valid_o = finished != '0;
  assign retire = retire_valid_o && retire_ready_i;

  always_comb begin
    retire_slot_o     = '0;
    retire_t_o        = '0;
    retire_count_o    = '0;
    retire_ended_o    = 1'b0;
    retire_contact_o  = 1'b0;
    retire_prev_occ_o = 1'b0;
    retire_proposal_o = 1'b0;
    retire_main_o     = 1'b0;
    retire_done_o     = 1'b0;
    retire_walk_o     = '0;
    retire_cursor_o   = '0;
    for (int th = 0; th < NumThreads; th++) begin
      if (retire_thread[th]) begin
        retire_slot_o |= slot_q[th];
        retire_t_o |= end_t_q[th];
        retire_count_o |= count_q[th];
        retire_ended_o |= end_ended_q[th];
        retire_contact_o |= contact_q[th];
        retire_prev_occ_o |= prev_occ_q[th];
        retire_proposal_o |= proposal_q[th];
        retire_main_o |= main_q[th];
        retire_done_o |= end_done_q[th];
        retire_walk_o.phase |= end_phase_q[th];
        retire_walk_o.enter |= end_enter_q[th];
        retire_walk_o.gap |= end_gap_q[th];
        retire_walk_o.anchored |= anchored_q[th];
        retire_walk_o.prev |= prev_iv_q[th];
        retire_cursor_o.seen |= seen_q[th];
        retire_cursor_o.anchor |= anchor_q[th];
        retire_cursor_o.codes |= codes_q[th];
        retire_cursor_o.prop_n |= SEEN_W'(count_q[th]);
        retire_cursor_o.t |= first_t_q[th];
        retire_cursor_o.walk |= first_walk_q[th];
      end
    end
    // main cursor
    if (retire_main_o) begin
      retire_cursor_o.t = retire_t_o[TW-1] ? '1 : retire_t_o[FIX_W-1:0];
      retire_cursor_o.walk = retire_walk_o;
      retire_cursor_o.prop_n = SEEN_W'(SEG_MAX);
    end else begin
      retire_cursor_o.seen   = '0;
      retire_cursor_o.anchor = '0;
      retire_cursor_o.codes  = '0;
    end
  end

  // next t and the far tests of a thread's next point, formed where its t is written so that
  // the issue stage only selects them
  logic [TW-1:0] load_t_next;
  logic load_beyond;
  logic load_last;
  logic [TW-1:0] back_t_next;
  logic back_beyond;
  logic back_last;
  logic [FIX_W-1:0] skip_far;
  logic [TW:0] skip_far_less;
  logic [TW-1:0] skip_t_next;
  logic skip_beyond;
  logic skip_last;

  assign load_t_next = TW'(load_t_i) + TW'(dt_i);
  assign load_beyond = TW'(load_t_i) > TW'(load_far_i);
  assign load_last   = $signed({2'b0, load_t_i}) > $signed(load_far_less_i);

  assign back_t_next = step_t_q + TW'(dt_i);
  assign back_beyond = step_t_q > TW'(step_far_q);
  assign back_last   = $signed({1'b0, step_t_q}) > $signed(step_far_less_q);

  always_comb begin
    skip_far      = '0;
    skip_far_less = '0;
    for (int th = 0; th < NumThreads; th++) begin
      if (skip_thread == ThreadW'(th)) begin
        skip_far |= far_q[th];
        skip_far_less |= far_less_q[th];
      end
    end
  end

  assign skip_t_next = skip_t + TW'(dt_i);
  assign skip_beyond = skip_t > TW'(skip_far);
  assign skip_last   = $signed({1'b0, skip_t}) > $signed(skip_far_less);

  // landing point phase
  logic [GRID_PHASE_W-1:0] skip_base;
  logic [GRID_PHASE_W-1:0] skip_phase;
  logic skip_enter;
  logic skip_gap;

  always_comb begin
    logic [4:0] reach;
    logic [4:0] crossed;
    skip_base = '0;
    for (int th = 0; th < NumThreads; th++) begin
      if (skip_thread == ThreadW'(th)) begin
        skip_base |= skip_phase_q[th];
      end
    end
    skip_phase = skip_base + GRID_PHASE_W'(skip_count);
    reach = 5'(skip_base & iv_mask) + 5'(skip_count);
    crossed = reach >> prop_p_i;
    skip_enter = skip_long || (crossed != '0);
    skip_gap = skip_long || (crossed > 5'd1);
  end

  // jump landing, t plus the span in shifted copies of dt, one add to each stage
  localparam int unsigned JumpW = TW + 3;
  localparam logic [TW-1:0] TMax = '1;

  logic [2:0] jump_valid_q;
  logic [FIX_W-1:0] jump_dt_q;
  logic [2:0][ThreadW-1:0] jump_thread_q;
  logic [3:0] jump_span_q;
  logic [FIX_W-1:0] jump_t_q;
  logic [JumpW-1:0] jump_base_q;
  logic [JumpW-1:0] jump_offset_q;
  logic [TW-1:0] jump_land_q;
  logic [2:0][GRID_PHASE_W-1:0] jump_phase_q;
  logic [2:0] jump_enter_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jump_valid_q <= '0;
    end else begin
      jump_valid_q <= {jump_valid_q[1:0], dec_jump};
    end
  end

  // the jump reads its own copy of dt, a cycle late after a change, because the load of the jump
  // adders on the frame register slowed the skip's path from it past the clock
  always_ff @(posedge clk_i) begin
    jump_dt_q <= dt_i;
  end

  always_ff @(posedge clk_i) begin
    logic [GRID_PHASE_W-1:0] landing;
    logic [JumpW-1:0] upper;
    logic [JumpW-1:0] sum;
    landing = dec_tag_q.phase + GRID_PHASE_W'(dec_jump_span);
    jump_thread_q[0] <= dec_tag_q.thread;
    jump_span_q      <= dec_jump_span;
    jump_t_q         <= dec_t_q;
    jump_phase_q[0]  <= landing;
    jump_enter_q[0]  <= (landing & iv_mask) == '0;

    if (jump_span_q[3]) begin
      upper = JumpW'(jump_dt_q) << 3;
    end else begin
      upper = jump_span_q[2] ? (JumpW'(jump_dt_q) << 2) : '0;
    end
    jump_base_q      <= JumpW'(jump_t_q) + (jump_span_q[0] ? JumpW'(jump_dt_q) : '0);
    jump_offset_q    <= (jump_span_q[1] ? (JumpW'(jump_dt_q) << 1) : '0) + upper;
    jump_thread_q[1] <= jump_thread_q[0];
    jump_phase_q[1]  <= jump_phase_q[0];
    jump_enter_q[1]  <= jump_enter_q[0];

    sum = jump_base_q + jump_offset_q;
    jump_land_q      <= (sum > JumpW'(TMax)) ? TMax : sum[TW-1:0];
    jump_thread_q[2] <= jump_thread_q[1];
    jump_phase_q[2]  <= jump_phase_q[1];
    jump_enter_q[2]  <= jump_enter_q[1];
  end

  logic jump_valid;
  logic [ThreadW-1:0] jump_thread;
  logic [FIX_W-1:0] jump_far;
  logic [TW:0] jump_far_less;
  logic [TW-1:0] jump_t_next;
  logic jump_beyond;
  logic jump_last;

  assign jump_valid  = jump_valid_q[2];
  assign jump_thread = jump_thread_q[2];

  always_comb begin
    jump_far      = '0;
    jump_far_less = '0;
    for (int th = 0; th < NumThreads; th++) begin
      if (jump_thread == ThreadW'(th)) begin
        jump_far |= far_q[th];
        jump_far_less |= far_less_q[th];
      end
    end
  end

  assign jump_t_next = jump_land_q + TW'(jump_dt_q);
  assign jump_beyond = jump_land_q > TW'(jump_far);
  assign jump_last   = $signed({1'b0, jump_land_q}) > $signed(jump_far_less);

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
      jumping_q   <= '0;
      flight_q    <= '0;
    end else begin
      for (int th = 0; th < NumThreads; th++) begin
        flight_q[th] <= flight_q[th] + FlightW'(issue && step_thread[th])
            - FlightW'(dec_thread[th]);
        if (alloc_i && free_thread[th]) begin
          alloc_q[th] <= 1'b1;
        end
        if (load_valid_i && load_thread_i[th]) begin
          loaded_q[th]    <= 1'b1;
          exhausted_q[th] <= 1'b0;
          closed_q[th]    <= 1'b0;
          walking_q[th]   <= 1'b0;
          scouting_q[th]  <= 1'b0;
        end
        if (dec_thread[th] && dec_full && !dec_close_full) begin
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
        if (dec_jump && dec_thread[th]) begin
          jumping_q[th] <= 1'b1;
        end
        if (jump_valid && (jump_thread == ThreadW'(th))) begin
          jumping_q[th] <= 1'b0;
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
      if (load_valid_i && load_thread_i[th]) begin
        slot_q[th]      <= load_slot_i;
        t_q[th]         <= TW'(load_t_i);
        t_next_q[th]    <= load_t_next;
        beyond_q[th]    <= load_beyond;
        last_q[th]      <= load_last;
        far_q[th]       <= load_far_i;
        far_less_q[th]  <= load_far_less_i;
        org_q[th]       <= load_org_i;
        dir_q[th]       <= load_dir_i;
        bound_q[th]     <= load_bound_i;
        count_q[th]     <= '0;
        len_q[th]       <= load_len_i;
        limit_q[th]     <= load_len_i;
        contact_q[th]   <= 1'b0;
        prev_occ_q[th]  <= load_prev_occ_i;
        end_t_q[th]     <= TW'(load_t_i);
        end_ended_q[th] <= 1'b0;
        end_done_q[th]  <= 1'b0;
        proposal_q[th]  <= load_proposal_i;
        main_q[th]      <= load_main_i;
        phase_q[th]     <= load_walk_i.phase;
        enter_q[th]     <= load_walk_i.enter;
        gap_q[th]       <= load_walk_i.gap;
        anchored_q[th]  <= load_walk_i.anchored;
        prev_iv_q[th]   <= load_walk_i.prev;
        seen_q[th]      <= load_seen_i;
        anchor_q[th]    <= load_anchor_i;
        codes_q[th]     <= load_codes_i;
        end_phase_q[th] <= load_walk_i.phase;
        end_enter_q[th] <= load_walk_i.enter;
        end_gap_q[th]   <= load_walk_i.gap;
      end
      if (step_valid_q && step_thread_q[th]) begin
        t_q[th]      <= step_t_q;
        t_next_q[th] <= back_t_next;
        beyond_q[th] <= back_beyond;
        last_q[th]   <= back_last;
        phase_q[th]  <= step_phase_q;
        enter_q[th]  <= (step_phase_q & iv_mask) == '0;
        gap_q[th]    <= 1'b0;
      end
      if (skip_valid && (skip_thread == ThreadW'(th))) begin
        t_q[th]      <= skip_t;
        t_next_q[th] <= skip_t_next;
        beyond_q[th] <= skip_beyond;
        last_q[th]   <= skip_last;
        phase_q[th]  <= skip_phase;
        enter_q[th]  <= skip_enter;
        gap_q[th]    <= skip_gap;
      end
      if (jump_valid && (jump_thread == ThreadW'(th))) begin
        t_q[th]      <= jump_land_q;
        t_next_q[th] <= jump_t_next;
        beyond_q[th] <= jump_beyond;
        last_q[th]   <= jump_last;
        phase_q[th]  <= jump_phase_q[2];
        enter_q[th]  <= jump_enter_q[2];
        gap_q[th]    <= 1'b0;
      end
      if (dec_skip && dec_thread[th]) begin
        skip_phase_q[th] <= dec_tag_q.phase;
      end
      if (dec_emit && dec_thread[th] && (dec_count == '0)) begin
        first_t_q[th] <= dec_t_q;
        first_walk_q[th] <= '{
            phase: dec_tag_q.phase,
            enter: dec_tag_q.enter,
            gap: dec_tag_q.gap,
            anchored: anchored_q[th],
            prev: prev_iv_q[th]
        };
      end
      if (dec_thread[th] && dec_walked && !dec_found) begin
        anchored_q[th] <= dec_iv_anchored;
        prev_iv_q[th]  <= dec_iv_prev;
        seen_q[th]     <= dec_seen_new;
        anchor_q[th]   <= dec_anchor_new;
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
        end_done_q[th]  <= dec_main_done;
        if (dec_tag_q.beyond || dec_found) begin
          end_phase_q[th] <= dec_tag_q.phase;
          end_enter_q[th] <= dec_tag_q.enter;
          end_gap_q[th]   <= dec_tag_q.gap;
        end else begin
          end_phase_q[th] <= dec_tag_q.phase + 1'b1;
          end_enter_q[th] <= ((dec_tag_q.phase + 1'b1) & iv_mask) == '0;
          end_gap_q[th]   <= 1'b0;
        end
      end
    end
  end

  assign busy_o = (|alloc_q) || (credit_q != CreditW'(QueueDepth));

  // every credit is free, held by a point between issue and decision, or held by a queued
  // sample, so a decided sample always finds room in the queue
  function automatic int unsigned points_in_flight(logic [NumThreads-1:0][FlightW-1:0] flight);
    int unsigned total;
    total = 0;
    for (int th = 0; th < NumThreads; th++) begin
      total += 32'(flight[th]);
    end
    return total;
  endfunction

  assign perf_point_o  = issue;
  assign perf_skip_o   = dec_skip;
  assign perf_credit_o = eligible != '0;
  assign perf_held_o   = alloc_q != '0;

`ifndef FTB_NO_ASSERT
  // interval checks
  logic [NumThreads-1:0] prop_seen_q;
  logic [NumThreads-1:0][FIX_W-1:0] prop_t_q;
  logic [NumThreads-1:0][GRID_PHASE_W-1:0] prop_phase_q;
  logic [NumThreads-1:0] main_known_q;
  logic [NumThreads-1:0][FIX_W-1:0] main_anchor_t_q;
  logic [NumThreads-1:0][CNT_W:0] main_taken_q;
  logic [FIX_W-1:0] check_prop_t;
  logic [GRID_PHASE_W-1:0] check_prop_phase;
  logic [FIX_W-1:0] check_anchor_t;
  logic [CNT_W:0] check_taken;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prop_seen_q  <= '0;
      main_known_q <= '0;
    end else begin
      for (int th = 0; th < NumThreads; th++) begin
        if (load_valid_i && load_thread_i[th]) begin
          prop_seen_q[th]  <= 1'b0;
          main_known_q[th] <= 1'b0;
        end
        if (dec_emit && dec_thread[th] && dec_proposal) begin
          prop_seen_q[th]  <= 1'b1;
          prop_t_q[th]     <= dec_t_q;
          prop_phase_q[th] <= dec_phase;
        end
        if (dec_thread[th] && dec_walked && !dec_found && dec_main && dec_is_anchor) begin
          main_known_q[th]    <= 1'b1;
          main_anchor_t_q[th] <= dec_t_q;
          main_taken_q[th]    <= (CNT_W + 1)'(dec_emit);
        end else if (dec_emit && dec_thread[th] && dec_main) begin
          main_taken_q[th] <= main_taken_q[th] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    check_prop_t = '0;
    check_prop_phase = '0;
    check_anchor_t = '0;
    check_taken = '0;
    for (int th = 0; th < NumThreads; th++) begin
      if (dec_thread[th]) begin
        check_prop_t |= prop_t_q[th];
        check_prop_phase |= prop_phase_q[th];
        check_anchor_t |= main_anchor_t_q[th];
        check_taken |= main_taken_q[th];
      end
    end
  end

  logic check_later_interval;
  logic check_main_prior;
  logic [63:0] check_offset;
  logic check_on_step;
  logic check_inside;

  assign check_later_interval = 64'(dec_t_q) - 64'(check_prop_t)
      >= (64'(iv_mask) + 64'd1 - 64'(check_prop_phase)) * 64'(dt_i);
  assign check_main_prior = dec_emit && dec_main && !dec_is_anchor && |(dec_thread & main_known_q);
  assign check_offset = 64'(dec_t_q) - 64'(check_anchor_t);
  assign check_on_step = check_offset % (64'(dt_i) << dec_shift) == 0;
  assign check_inside = check_offset < (64'(iv_mask) + 64'd1 - 64'(dec_anchor_new)) * 64'(dt_i);

  // jump landing against a plain multiply
  logic [2:0][63:0] check_jump_q;

  always_ff @(posedge clk_i) begin
    check_jump_q <= {check_jump_q[1:0], 64'(dec_t_q) + 64'(dec_jump_span) * 64'(dt_i)};
  end

  `FTB_ASSERT(
      jump_land_exact,
      jump_valid |-> 64'(jump_land_q) == ((check_jump_q[2] > 64'(TMax)) ? 64'(TMax) : check_jump_q[2]))

  // one proposal sample per interval
  `FTB_ASSERT(prop_one_per_interval,
              dec_emit && dec_proposal && |(dec_thread & prop_seen_q) |-> check_later_interval)
  `FTB_ASSERT(prop_is_anchor, dec_emit && dec_proposal |-> dec_is_anchor)
  // main samples at f + i S / n
  `FTB_ASSERT(main_code_set, dec_emit && dec_main |-> dec_code != '0)
  `FTB_ASSERT(main_within_count,
              check_main_prior |-> check_taken < (CNT_W + 1)'(prop_count_samples(dec_code)))
  `FTB_ASSERT(main_on_step, check_main_prior |-> check_on_step && check_inside)
  `FTB_ASSERT(main_none_past_far,
              dec_valid_q && dec_main && dec_tag_q.beyond && dec_live |-> !dec_later)
`endif

  `FTB_ASSERT(thread_loaded_allocated, (loaded_q & ~alloc_q) == '0)
  `FTB_ASSERT(thread_one_stepping, $countones(stepping_q) <= 1)
  `FTB_ASSERT(thread_alloc_free, alloc_i |-> free_thread != '0)
  `FTB_ASSERT(thread_load_free, load_valid_i |-> ((load_thread_i & alloc_q & ~loaded_q) != '0))
  `FTB_ASSERT(thread_dec_loaded, dec_valid_q |-> ((dec_thread & loaded_q) != '0))
  `FTB_ASSERT(skip_thread_waiting, skip_valid |-> skipping_q[skip_thread])
  `FTB_ASSERT(skip_no_point, skip_valid |-> flight_q[skip_thread] == '0)
  `FTB_ASSERT(
      jump_thread_waiting,
      jump_valid |-> jumping_q[jump_thread] && !skipping_q[jump_thread] && !stepping_q[jump_thread])
  `FTB_ASSERT(jump_not_skipping, dec_jump |-> !dec_skip && !dec_close)
  `FTB_ASSERT(jump_span_range, dec_jump |-> (dec_jump_span >= 4'd2) && (dec_jump_span <= 4'd8))
  `FTB_ASSERT(jump_no_load, load_valid_i |-> (load_thread_i & jumping_q) == '0)
  `FTB_ASSERT(count_bound, dec_emit |-> dec_count < dec_limit)
  `FTB_ASSERT(limit_bound, dec_valid_q |-> dec_limit <= dec_len)
  `FTB_ASSERT(credit_bound, 32'(credit_q) <= QueueDepth)
  `FTB_ASSERT(credit_conserved, 32'(credit_q) + points_in_flight(flight_q
              ) + 32'(queue_count) == QueueDepth)
  `FTB_ASSERT(queue_no_overflow, dec_emit |-> queue_ready)
  `FTB_ASSERT(scout_full, dec_valid_q && dec_scouting |-> dec_count == dec_limit)
  `FTB_ASSERT_HS(sample_stable, sample_valid_o, sample_ready_i, sample_o)
  `FTB_ASSERT_KNOWN(sample_valid_known, sample_valid_o)
  `FTB_ASSERT_KNOWN(retire_valid_known, retire_valid_o)
  `FTB_COVER(all_threads_busy, &alloc_q)
  `FTB_COVER(credit_empty, (credit_q == '0) && (|eligible))
  `FTB_COVER(retire_blocked, retire_valid_o && !retire_ready_i)
  `FTB_COVER(skip_taken, dec_skip)
  `FTB_COVER(dead_close, dec_close && dec_dead_q)
  `FTB_COVER(scout_found, dec_found)

endmodule
