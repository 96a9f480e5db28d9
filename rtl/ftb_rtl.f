+incdir+rtl
rtl/ftb_pkg.sv
rtl/ftb_raygen_pkg.sv
rtl/ftb_hint_pkg.sv
rtl/ftb_marcher_pkg.sv
rtl/ftb_axi_slice.sv
rtl/ftb_axi.sv
rtl/ftb_axi_rbuf.sv
rtl/ftb_binner.sv
rtl/ftb_compositor.sv
rtl/ftb_encoder.sv
rtl/ftb_exp2.sv
rtl/ftb_feature_store.sv
rtl/ftb_fifo.sv
rtl/ftb_fp16_add.sv
rtl/ftb_fp16_from_fixed.sv
rtl/ftb_fp16_mul.sv
rtl/ftb_hint_reader.sv
rtl/ftb_hint_reader_fetch.sv
rtl/ftb_hint_reader_filter.sv
rtl/ftb_job.sv
rtl/ftb_job_loader.sv
rtl/ftb_job_perf.sv
rtl/ftb_job_queue.sv
rtl/ftb_job_regs.sv
rtl/ftb_level_engine.sv
rtl/ftb_marcher.sv
rtl/ftb_marcher_lane.sv
rtl/ftb_marcher_walk.sv
rtl/ftb_marcher_occ.sv
rtl/ftb_marcher_pos.sv
rtl/ftb_marcher_product.sv
rtl/ftb_marcher_skip.sv
rtl/ftb_marcher_turn.sv
rtl/ftb_ram_1r1w.sv
rtl/ftb_ram_sp.sv
rtl/ftb_raygen.sv
rtl/ftb_raygen_camera.sv
rtl/ftb_raygen_coord.sv
rtl/ftb_raygen_delay.sv
rtl/ftb_raygen_lane.sv
rtl/ftb_raygen_newton_scale.sv
rtl/ftb_raygen_norm.sv
rtl/ftb_raygen_rate.sv
rtl/ftb_raygen_recip.sv
rtl/ftb_raygen_rotate.sv
rtl/ftb_raygen_row.sv
rtl/ftb_raygen_rsqrt.sv
rtl/ftb_raygen_slab.sv
rtl/ftb_raygen_start.sv
rtl/ftb_raygen_recip_step.sv
rtl/ftb_raytable.sv
rtl/ftb_raytable_finalize.sv
rtl/ftb_raytable_lane.sv
rtl/ftb_recip_seed.sv
rtl/ftb_rsqrt_seed.sv
rtl/ftb_rst_sync.sv
rtl/ftb_tagmgr.sv
rtl/ftb_tagmgr_slot.sv
rtl/ftb_tagmgr_drain.sv
rtl/ftb_writeback.sv
rtl/ftb_writeback_drain.sv
rtl/ftb_top.sv
