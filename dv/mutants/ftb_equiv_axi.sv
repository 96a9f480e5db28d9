// the hint client's read data is only defined while its read valid is set, which is how the
// hint reader takes it (its beat buffer writes only under the valid), so it is compared in those
// cycles only
module ftb_equiv_axi
  import ftb_pkg::*;
#(
    parameter int unsigned DescBufBeats  = 64,
    parameter int unsigned SceneBufBeats = 256
) (
    input logic clk_i,
    input logic rst_ni,

    // descriptor reader
    input  logic       desc_ar_valid_i,
    output logic       desc_ar_ready_o,
    input  axi_addr_t  desc_ar_i,
    output logic       desc_r_valid_o,
    input  logic       desc_r_ready_i,
    output axi_rdata_t desc_r_o,

    // scene loader
    input  logic       scene_ar_valid_i,
    output logic       scene_ar_ready_o,
    input  axi_addr_t  scene_ar_i,
    output logic       scene_r_valid_o,
    input  logic       scene_r_ready_i,
    output axi_rdata_t scene_r_o,

    // hint reader
    input  logic       hint_ar_valid_i,
    output logic       hint_ar_ready_o,
    input  axi_addr_t  hint_ar_i,
    output logic       hint_r_valid_o,
    input  logic       hint_r_ready_i,
    output axi_rdata_t hint_r_o,

    // tile writeback
    input  logic             pixel_aw_valid_i,
    output logic             pixel_aw_ready_o,
    input  axi_addr_t        pixel_aw_i,
    input  logic             pixel_w_valid_i,
    output logic             pixel_w_ready_o,
    input  axi_wdata_t       pixel_w_i,
    output logic             pixel_b_valid_o,
    input  logic             pixel_b_ready_i,
    output logic       [1:0] pixel_b_resp_o,

    // axi4 manager
    output logic [  AXI_ID_W-1:0] m_axi_awid_o,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr_o,
    output logic [ AXI_LEN_W-1:0] m_axi_awlen_o,
    output logic [           2:0] m_axi_awsize_o,
    output logic [           1:0] m_axi_awburst_o,
    output logic                  m_axi_awlock_o,
    output logic [           3:0] m_axi_awcache_o,
    output logic [           2:0] m_axi_awprot_o,
    output logic                  m_axi_awvalid_o,
    input  logic                  m_axi_awready_i,
    output logic [AXI_DATA_W-1:0] m_axi_wdata_o,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb_o,
    output logic                  m_axi_wlast_o,
    output logic                  m_axi_wvalid_o,
    input  logic                  m_axi_wready_i,
    input  logic [  AXI_ID_W-1:0] m_axi_bid_i,
    input  logic [           1:0] m_axi_bresp_i,
    input  logic                  m_axi_bvalid_i,
    output logic                  m_axi_bready_o,
    output logic [  AXI_ID_W-1:0] m_axi_arid_o,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr_o,
    output logic [ AXI_LEN_W-1:0] m_axi_arlen_o,
    output logic [           2:0] m_axi_arsize_o,
    output logic [           1:0] m_axi_arburst_o,
    output logic                  m_axi_arlock_o,
    output logic [           3:0] m_axi_arcache_o,
    output logic [           2:0] m_axi_arprot_o,
    output logic                  m_axi_arvalid_o,
    input  logic                  m_axi_arready_i,
    input  logic [  AXI_ID_W-1:0] m_axi_rid_i,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata_i,
    input  logic [           1:0] m_axi_rresp_i,
    input  logic                  m_axi_rlast_i,
    input  logic                  m_axi_rvalid_i,
    output logic                  m_axi_rready_o
);

  axi_rdata_t hint_data;

  ftb_axi #(
      .DescBufBeats (DescBufBeats),
      .SceneBufBeats(SceneBufBeats)
  ) u_axi (
      .*,
      .hint_r_o(hint_data)
  );

  assign hint_r_o = hint_r_valid_o ? hint_data : '0;

endmodule
