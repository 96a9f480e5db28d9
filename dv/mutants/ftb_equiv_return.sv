module ftb_equiv_return
  import ftb_pkg::*;
#(
    parameter int unsigned NumSlots = 8,
    parameter int unsigned SegMax   = 2
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  frame_cfg_t                  cfg_i,
    input  logic                        enc_valid_i,
    output logic                        enc_ready_o,
    input  enc_out_t                    enc_i,
    input  logic                        squash_valid_i,
    input  tag_t                        squash_i,
    output logic       [  NumSlots-1:0] slot_dead_o,
    output logic                        mlp_req_valid_o,
    input  logic                        mlp_req_ready_i,
    output logic       [     TAG_W-1:0] mlp_req_tag_o,
    output logic       [MLP_FEAT_W-1:0] mlp_req_feat_o,
    input  logic                        mlp_rsp_valid_i,
    input  logic       [     TAG_W-1:0] mlp_rsp_tag_i,
    input  logic       [ MLP_RSP_W-1:0] mlp_rsp_data_i,
    input  logic                        seg_count_valid_i,
    input  seg_count_t                  seg_count_i,
    output logic                        seg_done_valid_o,
    output logic       [    SLOT_W-1:0] seg_done_slot_o,
    output logic                        acc_rd_valid_o,
    output logic       [    SLOT_W-1:0] acc_rd_slot_o,
    input  acc_t                        acc_rd_data_i,
    output logic                        acc_wr_valid_o,
    output acc_wr_t                     acc_wr_o,
    output logic                        handback_valid_o,
    output handback_t                   handback_o,
    output logic                        tag_error_o,
    output logic                        idle_o
);

  logic      pick_valid;
  logic      pick_ready;
  pick_t     pick;
  logic      rb_rd_valid;
  tag_t      rb_rd_tag;
  rb_entry_t rb_rd_entry;

  ftb_tagmgr #(
      .NumSlots(NumSlots),
      .SegMax  (SegMax)
  ) u_tagmgr (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .enc_valid_i      (enc_valid_i),
      .enc_ready_o      (enc_ready_o),
      .enc_i            (enc_i),
      .squash_valid_i   (squash_valid_i),
      .squash_i         (squash_i),
      .slot_dead_o      (slot_dead_o),
      .mlp_req_valid_o  (mlp_req_valid_o),
      .mlp_req_ready_i  (mlp_req_ready_i),
      .mlp_req_tag_o    (mlp_req_tag_o),
      .mlp_req_feat_o   (mlp_req_feat_o),
      .mlp_rsp_valid_i  (mlp_rsp_valid_i),
      .mlp_rsp_tag_i    (mlp_rsp_tag_i),
      .mlp_rsp_data_i   (mlp_rsp_data_i),
      .seg_count_valid_i(seg_count_valid_i),
      .seg_count_i      (seg_count_i),
      .seg_done_valid_o (seg_done_valid_o),
      .seg_done_slot_o  (seg_done_slot_o),
      .pick_valid_o     (pick_valid),
      .pick_ready_i     (pick_ready),
      .pick_o           (pick),
      .rb_rd_valid_i    (rb_rd_valid),
      .rb_rd_tag_i      (rb_rd_tag),
      .rb_rd_entry_o    (rb_rd_entry),
      .handback_valid_i (handback_valid_o),
      .handback_i       (handback_o),
      .tag_error_o      (tag_error_o),
      .idle_o           (idle_o),
      .perf_issue_o     (),
      .perf_stall_o     (),
      .perf_squashed_o  (),
      .perf_terminated_o(),
      .perf_term_last_o ()
  );

  ftb_compositor #(
      .SegMax(SegMax)
  ) u_compositor (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg_i),
      .pick_valid_i     (pick_valid),
      .pick_ready_o     (pick_ready),
      .pick_i           (pick),
      .rb_rd_valid_o    (rb_rd_valid),
      .rb_rd_tag_o      (rb_rd_tag),
      .rb_rd_entry_i    (rb_rd_entry),
      .acc_rd_valid_o   (acc_rd_valid_o),
      .acc_rd_slot_o    (acc_rd_slot_o),
      .acc_rd_data_i    (acc_rd_data_i),
      .acc_wr_valid_o   (acc_wr_valid_o),
      .acc_wr_o         (acc_wr_o),
      .handback_valid_o (handback_valid_o),
      .handback_o       (handback_o),
      .perf_composited_o()
  );

endmodule
