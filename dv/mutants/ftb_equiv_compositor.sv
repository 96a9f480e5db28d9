// the read tag is only defined while the read valid is set, which is how the tag manager
// takes it (its result and side RAMs read, and its bank register loads, only under the
// valid), so it is compared in those cycles only
module ftb_equiv_compositor
  import ftb_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  frame_cfg_t              cfg_i,
    input  logic                    pick_valid_i,
    output logic                    pick_ready_o,
    input  pick_t                   pick_i,
    output logic                    rb_rd_valid_o,
    output tag_t                    rb_rd_tag_o,
    input  rb_entry_t               rb_rd_entry_i,
    output logic                    acc_rd_valid_o,
    output logic       [SLOT_W-1:0] acc_rd_slot_o,
    input  acc_t                    acc_rd_data_i,
    output logic                    acc_wr_valid_o,
    output acc_wr_t                 acc_wr_o,
    output logic                    handback_valid_o,
    output handback_t               handback_o,
    output logic                    perf_composited_o
);

  tag_t read_tag;

  ftb_compositor u_compositor (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg_i),
      .pick_valid_i     (pick_valid_i),
      .pick_ready_o     (pick_ready_o),
      .pick_i           (pick_i),
      .rb_rd_valid_o    (rb_rd_valid_o),
      .rb_rd_tag_o      (read_tag),
      .rb_rd_entry_i    (rb_rd_entry_i),
      .acc_rd_valid_o   (acc_rd_valid_o),
      .acc_rd_slot_o    (acc_rd_slot_o),
      .acc_rd_data_i    (acc_rd_data_i),
      .acc_wr_valid_o   (acc_wr_valid_o),
      .acc_wr_o         (acc_wr_o),
      .handback_valid_o (handback_valid_o),
      .handback_o       (handback_o),
      .perf_composited_o(perf_composited_o)
  );

  assign rb_rd_tag_o = rb_rd_valid_o ? read_tag : '0;

endmodule
