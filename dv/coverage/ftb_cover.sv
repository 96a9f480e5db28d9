module ftb_cover
  import ftb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic rst_sync_ni,

    // job unit
    input logic [NUM_IRQ-1:0] irq_set_i,
    input logic               irq_i,
    input logic               psel_i,
    input logic               first_access_i,
    input logic               pwrite_i,
    input logic               addr_listed_i,
    input logic               addr_misaligned_i,
    input logic               addr_read_only_i,
    input logic               addr_ring_i,
    input logic               ring_locked_i,
    input logic               index_error_i,
    input logic               write_en_i,
    input logic               write_frame_reg_i,
    input logic               frame_busy_i,
    input logic               frame_accept_i,
    input logic               frame_done_i,
    input logic               start_req_i,
    input logic               load_req_i,
    input logic               load_refuse_i,
    input logic               load_pending_i,
    input logic               engine_idle_i,
    input logic               queue_no_scene_i,
    input logic               loader_done_i,
    input logic               loader_error_i,
    input logic               queue_load_error_i,
    input logic               queue_fetch_start_i,
    input logic               queue_fetch_end_i,
    input logic               queue_frame_i,
    input logic               queue_ctrl_write_i,
    input logic               queue_enable_i,
    input logic               queue_enable_data_i,
    input logic               queue_prod_write_i,
    input logic               queue_start_i,

    // ray table and generator
    input logic                 ctx_grant_valid_i,
    input logic                 ctx_grant_ready_i,
    input logic [  NUM_CTX-1:0] ctx_busy_i,
    input logic [NUM_LANES-1:0] const_px_valid_i,
    input logic [NUM_LANES-1:0] const_px_ready_i,
    input logic [NUM_LANES-1:0] lane_admit_i,
    input logic [NUM_LANES-1:0] lane_free_i,

    // marcher
    input logic [2*NUM_LANES-1:0] dead_close_i,

    // binner
    input logic               bin_in_valid_i,
    input logic               bin_in_take_i,
    input logic [BRICK_W-1:0] bin_in_brick_i,
    input logic               bin_join_ok_i,
    input logic               bin_no_free_i,
    input logic               bin_age_close_i,
    input logic               bin_fill_i,
    input level_cfg_t [NUM_LEVELS-1:0] level_i,

    // tag manager
    input logic                                    mlp_rsp_valid_i,
    input logic                                    quiet_i,
    input logic                                    credit_wait_i,
    input logic                                    outstanding_i,
    input logic       [NUM_SLOTS-1:0]              rsp_hit_i,
    input logic       [NUM_SLOTS-1:0]              handback_hit_i,
    input logic       [NUM_SLOTS-1:0]              squash_hit_i,
    input logic                                    rsp_at_handback_next_i,
    input logic                                    handback_terminate_i,
    input logic                                    term_last_i,
    input logic                                    seg_count_valid_i,
    input seg_count_t                              seg_count_i,
    input logic       [NUM_SLOTS-1:0][SEG_MAX-1:0] slot_reserved_i,
    input logic       [NUM_SLOTS-1:0][SEG_MAX-1:0] slot_valid_i,
    input logic       [NUM_SLOTS-1:0][  CNT_W-1:0] slot_next_i,

    // compositor
    input logic        sample_in_i,
    input mlp_result_t result_i,

    // hints
    input frame_cfg_t cfg_i,
    input logic       hint_stale_i,
    input logic       hint_idle_i,
    input logic       hint_write_error_i,
    input logic       hinted_i,
    input logic       floored_i
);

  localparam logic [FP16_W-1:0] Fp16Inf = 16'h7C00;
  localparam logic [FP16_W-1:0] Fp16One = 16'h3C00;

  function automatic logic is_nan(logic [FP16_W-1:0] value);
    return value[14:10] == 5'h1F && value[9:0] != '0;
  endfunction

  function automatic logic out_of_range(logic [FP16_W-1:0] value);
    return !is_nan(value) &&
        (value[FP16_W-1] && value[14:0] != '0 || !value[FP16_W-1] && value > Fp16One);
  endfunction

  // descriptor fetch, from its start to its last beat
  logic fetching_q;

  always_ff @(posedge clk_i or negedge rst_sync_ni) begin
    if (!rst_sync_ni) begin
      fetching_q <= 1'b0;
    end else if (queue_fetch_start_i) begin
      fetching_q <= 1'b1;
    end else if (queue_fetch_end_i) begin
      fetching_q <= 1'b0;
    end
  end

  // state of the slot whose count arrives
  logic [NUM_SLOTS-1:0] return_full;
  logic                 count_before;
  logic                 count_with;
  logic                 count_after;
  logic [    CNT_W-1:0] count_returned;

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    assign return_full[s] = &slot_valid_i[s];
  end

  assign count_before = seg_count_i.count != '0 && slot_reserved_i[seg_count_i.slot] == '0
      && slot_valid_i[seg_count_i.slot] == '0 && slot_next_i[seg_count_i.slot] == '0;
  assign count_with = slot_reserved_i[seg_count_i.slot] != '0;
  always_comb begin
    count_returned = '0;
    for (int i = 0; i < SEG_MAX; i++) begin
      count_returned = count_returned + CNT_W'(slot_valid_i[seg_count_i.slot][i]);
    end
  end

  assign count_after = seg_count_i.count != '0 && slot_reserved_i[seg_count_i.slot] == '0
      && count_returned == seg_count_i.count;

  // one brick per frame, counted from the binner input
  logic               one_brick_q;
  logic [        1:0] brick_samples_q;
  logic [BRICK_W-1:0] brick_q;

  always_ff @(posedge clk_i or negedge rst_sync_ni) begin
    if (!rst_sync_ni) begin
      one_brick_q     <= 1'b1;
      brick_samples_q <= '0;
      brick_q         <= '0;
    end else if (frame_accept_i) begin
      one_brick_q     <= 1'b1;
      brick_samples_q <= '0;
    end else if (bin_in_take_i) begin
      if (brick_samples_q == '0) begin
        brick_q <= bin_in_brick_i;
      end else if (brick_q != bin_in_brick_i) begin
        one_brick_q <= 1'b0;
      end
      if (brick_samples_q != 2'd3) begin
        brick_samples_q <= brick_samples_q + 1'b1;
      end
    end
  end

  // corner cases of the specification
  corner_term_last_in_flight :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni) term_last_i);
  corner_miss_background :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni)
      |(const_px_valid_i & const_px_ready_i));
  corner_frame_one_brick :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni)
      frame_done_i && one_brick_q && brick_samples_q >= 2'd2);
  corner_reset_mlp_outstanding :
  cover property (@(posedge clk_i) (rst_ni && rst_sync_ni && outstanding_i) ##1 !rst_ni);
  corner_sigma_infinite :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni)
      sample_in_i && result_i.sigma == Fp16Inf);
  corner_sigma_nan :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni) sample_in_i && is_nan(
      result_i.sigma
  ));

  // interrupts, one point per status bit
  irq_frame_done :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni) irq_set_i[IRQ_FRAME_DONE]);
  irq_scene_done :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni) irq_set_i[IRQ_SCENE_DONE]);
  irq_err_mlp_tag :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni) irq_set_i[IRQ_ERR_MLP_TAG]);
  irq_err_axi_read :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni) irq_set_i[IRQ_ERR_AXI_READ]);
  irq_err_axi_write :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni) irq_set_i[IRQ_ERR_AXI_WRITE]);
  irq_err_no_scene :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni) irq_set_i[IRQ_ERR_NO_SCENE]);
  irq_err_origin :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni) irq_set_i[IRQ_ERR_ORIGIN]);
  irq_err_load_busy :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni) irq_set_i[IRQ_ERR_LOAD_BUSY]);
  irq_err_start_busy :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni) irq_set_i[IRQ_ERR_START_BUSY]);
  irq_queue_empty :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni) irq_set_i[IRQ_QUEUE_EMPTY]);
  irq_err_desc_read :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni) irq_set_i[IRQ_ERR_DESC_READ]);
  irq_err_desc_bad :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni) irq_set_i[IRQ_ERR_DESC_BAD]);
  irq_err_queue_busy :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni) irq_set_i[IRQ_ERR_QUEUE_BUSY]);
  irq_err_scale :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni) irq_set_i[IRQ_ERR_SCALE]);

  // frames with INT8 levels
  logic int8_any;

  always_comb begin
    int8_any = 1'b0;
    for (int l = 0; l < NUM_LEVELS; l++) int8_any |= level_i[l].int8;
  end

  int8_register_frame :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni) frame_done_i && !queue_frame_i && int8_any);
  int8_queued_frame :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni) frame_done_i && queue_frame_i && int8_any);
  irq_err_hint_overlap :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni) irq_set_i[IRQ_ERR_HINT_OVERLAP]);
  irq_err_hint_read :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni) irq_set_i[IRQ_ERR_HINT_READ]);
  irq_output_rise :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni) $rose(irq_i));

  // frames with hints
  hint_read_frame :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni)
      frame_done_i && !queue_frame_i && cfg_i.hint_read);
  hint_write_frame :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni)
      frame_done_i && cfg_i.hint_write && !cfg_i.hint_read);
  hint_read_write_frame :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni)
      frame_done_i && cfg_i.hint_read && cfg_i.hint_write);
  hint_queued_frame :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni)
      frame_done_i && queue_frame_i && (cfg_i.hint_read || cfg_i.hint_write));
  hint_fov_frame :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni)
      frame_done_i && cfg_i.hint_read && cfg_i.fov_enable);
  hint_ray_ahead :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni) hinted_i);
  hint_miss_while_reading :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni)
      |(const_px_valid_i & const_px_ready_i) && cfg_i.hint_read && !hint_idle_i);
  hint_floor_transparent :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni) floored_i);
  hint_write_error_stale :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni) hint_write_error_i && !hint_stale_i);
  hint_stale_start :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni)
      frame_accept_i && hint_stale_i);
  hint_reset_reader_busy :
  cover property (@(posedge clk_i) (rst_ni && rst_sync_ni && !hint_idle_i) ##1 !rst_ni);

  // errors without a status bit
  err_apb_unlisted :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni) first_access_i && !addr_listed_i);
  err_apb_misaligned :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni)
      first_access_i && addr_listed_i && addr_misaligned_i);
  err_apb_read_only :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni)
      first_access_i && pwrite_i && addr_read_only_i);
  err_apb_ring_locked :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni)
      first_access_i && pwrite_i && addr_ring_i && ring_locked_i);
  err_apb_ring_index :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni)
      first_access_i && pwrite_i && index_error_i);
  err_mlp_quiet_window :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni) mlp_rsp_valid_i && quiet_i);
  err_sigma_negative :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni)
      sample_in_i && result_i.sigma[FP16_W-1] && !is_nan(
      result_i.sigma
  ) && result_i.sigma[14:0] != '0);
  err_rgb_nan :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni) sample_in_i && (is_nan(
      result_i.red
  ) || is_nan(
      result_i.green
  ) || is_nan(
      result_i.blue
  )));
  err_rgb_clamped :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni) sample_in_i && (out_of_range(
      result_i.red
  ) || out_of_range(
      result_i.green
  ) || out_of_range(
      result_i.blue
  )));
  err_queue_no_scene :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni) queue_no_scene_i);
  err_queue_load_read :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni) queue_load_error_i);

  // concurrent events
  event_write_during_frame :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni)
      write_en_i && write_frame_reg_i && frame_busy_i);
  event_rsp_at_handback :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni)
      |(rsp_hit_i & handback_hit_i) && rsp_at_handback_next_i);
  event_squash_with_rsp :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni) |(squash_hit_i & rsp_hit_i));
  event_rsp_at_termination :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni)
      |(rsp_hit_i & handback_hit_i) && handback_terminate_i);
  event_term_while_marching :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni) |dead_close_i);
  event_count_before_samples :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni) seg_count_valid_i && count_before);
  event_count_with_samples :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni) seg_count_valid_i && count_with);
  event_count_after_samples :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni) seg_count_valid_i && count_after);
  event_count_zero :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni)
      seg_count_valid_i && seg_count_i.count == '0);
  event_prod_write_at_cons_advance :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni)
      queue_prod_write_i && frame_done_i && queue_frame_i);
  event_enable_clear_during_fetch :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni)
      queue_ctrl_write_i && !queue_enable_data_i && fetching_q);
  event_enable_set_during_fetch :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni)
      queue_ctrl_write_i && queue_enable_data_i && queue_enable_i && fetching_q);
  event_enable_clear_at_start :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni)
      queue_ctrl_write_i && !queue_enable_data_i && queue_start_i);
  event_reset_during_fetch :
  cover property (@(posedge clk_i) (rst_ni && rst_sync_ni && fetching_q) ##1 !rst_ni);
  event_reset_during_queued_frame :
  cover property (@(posedge clk_i)
      (rst_ni && rst_sync_ni && queue_frame_i && frame_busy_i) ##1 !rst_ni);
  event_admit_and_free_one_lane :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni) |(lane_admit_i & lane_free_i));
  event_load_refused_mid_frame :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni) load_refuse_i && frame_busy_i);
  event_load_pending_after_done :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni)
      load_pending_i && !frame_busy_i && !engine_idle_i);
  event_start_and_load_one_write :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni) start_req_i && load_req_i);

  // resets in mid-traffic and the first access after release
  reset_mid_frame :
  cover property (@(posedge clk_i) (rst_ni && rst_sync_ni && frame_busy_i) ##1 !rst_ni);
  reset_first_access :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni) $rose(rst_sync_ni) && psel_i);

  // resource limits
  limit_bin_full_and_aged :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni) bin_age_close_i && bin_fill_i);
  limit_no_free_bin :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni)
      bin_in_valid_i && bin_no_free_i && !bin_join_ok_i);
  limit_mlp_credits :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni) credit_wait_i);
  limit_return_buffer_full :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni) |return_full);
  limit_context_refused :
  cover property (@(posedge clk_i) disable iff (!rst_sync_ni)
      ctx_grant_ready_i && !ctx_grant_valid_i && (&ctx_busy_i));

endmodule

bind ftb_top ftb_cover u_cover (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .rst_sync_ni(rst_sync_n),
    .irq_set_i(u_job.irq_set),
    .irq_i(irq_o),
    .psel_i(psel_i),
    .first_access_i(u_job.u_regs.first_access),
    .pwrite_i(u_job.u_regs.pwrite_q),
    .addr_listed_i(u_job.u_regs.addr_listed),
    .addr_misaligned_i(u_job.u_regs.paddr_q[1:0] != 2'b00),
    .addr_read_only_i(u_job.u_regs.addr_read_only),
    .addr_ring_i(u_job.u_regs.addr_ring),
    .ring_locked_i(u_job.queue_running || u_job.frame_busy_q),
    .index_error_i(u_job.u_regs.index_error),
    .write_en_i(u_job.u_regs.write_en),
    .write_frame_reg_i     (!(u_job.u_regs.word inside {ftb_pkg::REG_CTRL[11:2], ftb_pkg::REG_IRQ_STATUS[11:2],
                                                 ftb_pkg::REG_IRQ_ENABLE[11:2], ftb_pkg::REG_DQ_CTRL[11:2],
                                                 ftb_pkg::REG_DQ_PROD[11:2]})),
    .frame_busy_i(u_job.frame_busy_q),
    .frame_accept_i(u_job.frame_accept),
    .frame_done_i(u_job.frame_done),
    .start_req_i(u_job.start_req),
    .load_req_i(u_job.load_req),
    .load_refuse_i(u_job.load_refuse),
    .load_pending_i(u_job.load_pending_q),
    .engine_idle_i(u_job.engine_idle),
    .queue_no_scene_i(u_job.queue_no_scene),
    .loader_done_i(u_job.loader_done),
    .loader_error_i(u_job.loader_error),
    .queue_load_error_i(u_job.u_queue.halt_load),
    .queue_fetch_start_i(u_job.u_queue.fetch_start),
    .queue_fetch_end_i(u_job.u_queue.beat_last),
    .queue_frame_i(u_job.u_queue.queue_frame_q),
    .queue_ctrl_write_i(u_job.u_queue.ctrl_write_i),
    .queue_enable_i(u_job.u_queue.enable_q),
    .queue_enable_data_i(u_job.u_queue.write_data_i[0]),
    .queue_prod_write_i(u_job.u_queue.prod_write_i),
    .queue_start_i(u_job.u_queue.frame_start_o || u_job.u_queue.load_start_o),
    .ctx_grant_valid_i(ctx_grant_valid),
    .ctx_grant_ready_i(ctx_grant_ready),
    .ctx_busy_i(u_raytable.ctx_busy_q),
    .const_px_valid_i(const_px_valid),
    .const_px_ready_i(const_px_ready),
    .lane_admit_i({
      u_raytable.g_lane[3].u_lane.admit_hit,
      u_raytable.g_lane[2].u_lane.admit_hit,
      u_raytable.g_lane[1].u_lane.admit_hit,
      u_raytable.g_lane[0].u_lane.admit_hit
    }),
    .lane_free_i({
      u_raytable.g_lane[3].u_lane.free_valid_i,
      u_raytable.g_lane[2].u_lane.free_valid_i,
      u_raytable.g_lane[1].u_lane.free_valid_i,
      u_raytable.g_lane[0].u_lane.free_valid_i
    }),
    .dead_close_i({
      u_marcher.g_lane[3].u_lane.g_walker[1].u_walk.dec_close && u_marcher.g_lane[3].u_lane.g_walker[1].u_walk.dec_dead_q,
      u_marcher.g_lane[3].u_lane.g_walker[0].u_walk.dec_close && u_marcher.g_lane[3].u_lane.g_walker[0].u_walk.dec_dead_q,
      u_marcher.g_lane[2].u_lane.g_walker[1].u_walk.dec_close && u_marcher.g_lane[2].u_lane.g_walker[1].u_walk.dec_dead_q,
      u_marcher.g_lane[2].u_lane.g_walker[0].u_walk.dec_close && u_marcher.g_lane[2].u_lane.g_walker[0].u_walk.dec_dead_q,
      u_marcher.g_lane[1].u_lane.g_walker[1].u_walk.dec_close && u_marcher.g_lane[1].u_lane.g_walker[1].u_walk.dec_dead_q,
      u_marcher.g_lane[1].u_lane.g_walker[0].u_walk.dec_close && u_marcher.g_lane[1].u_lane.g_walker[0].u_walk.dec_dead_q,
      u_marcher.g_lane[0].u_lane.g_walker[1].u_walk.dec_close && u_marcher.g_lane[0].u_lane.g_walker[1].u_walk.dec_dead_q,
      u_marcher.g_lane[0].u_lane.g_walker[0].u_walk.dec_close && u_marcher.g_lane[0].u_lane.g_walker[0].u_walk.dec_dead_q
    }),
    .bin_in_valid_i(u_binner.in_valid_i),
    .bin_in_take_i(u_binner.in_take),
    .bin_in_brick_i(u_binner.in_brick),
    .bin_join_ok_i(u_binner.join_ok),
    .bin_no_free_i(u_binner.free_count_q == '0),
    .bin_age_close_i(u_binner.age_close),
    .bin_fill_i(u_binner.fill),
    .level_i(cfg.level),
    .mlp_rsp_valid_i(mlp_rsp_valid_i),
    .quiet_i(u_tagmgr.quiet_q),
    .credit_wait_i(u_tagmgr.enc_held_valid && (32'(u_tagmgr.outstanding_q) == MLP_MAX_OUT)),
    .outstanding_i(u_tagmgr.outstanding_q != '0),
    .rsp_hit_i(u_tagmgr.rsp_hit),
    .handback_hit_i(u_tagmgr.handback_hit),
    .squash_hit_i(u_tagmgr.squash_hit),
    .rsp_at_handback_next_i(u_tagmgr.rsp_tag.idx == u_tagmgr.handback_next_q),
    .handback_terminate_i(u_tagmgr.handback_terminate_q),
    .term_last_i(u_tagmgr.perf_term_last_o),
    .seg_count_valid_i(seg_count_valid),
    .seg_count_i(seg_count),
    .slot_reserved_i(u_tagmgr.slot_reserved),
    .slot_valid_i(u_tagmgr.slot_valid),
    .slot_next_i(u_tagmgr.slot_next),
    .sample_in_i(u_compositor.entry_token_q.valid && u_compositor.entry_token_q.sample),
    .result_i(u_compositor.entry_q.result),
    .cfg_i(cfg),
    .hint_stale_i(u_job.hint_stale_q),
    .hint_idle_i(hint_idle),
    .hint_write_error_i(hint_write_error),
    .hinted_i(perf_hinted != '0),
    .floored_i(u_compositor.floor_a_q && u_compositor.attenuation != ftb_pkg::ONE_Q1_23)
);
