`timescale 1ns / 1ps

module tb_reset_x;

  import ftb_pkg::*;

  localparam int unsigned ResetCycles = 16;
  localparam int unsigned CheckCycles = 256;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic rst_n;

  // handshake inputs idle, every data input unknown
  logic psel;
  logic penable;
  logic m_axi_awready;
  logic m_axi_wready;
  logic m_axi_bvalid;
  logic m_axi_arready;
  logic m_axi_rvalid;
  logic mlp_req_ready;
  logic mlp_rsp_valid;

  logic pready;
  logic pslverr;
  logic m_axi_awvalid;
  logic m_axi_wvalid;
  logic m_axi_wlast;
  logic m_axi_bready;
  logic m_axi_arvalid;
  logic m_axi_rready;
  logic mlp_req_valid;
  logic irq;

  logic [APB_DATA_W-1:0] prdata;
  logic [AXI_ID_W-1:0] m_axi_awid;
  logic [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [AXI_LEN_W-1:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_awlock;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic [AXI_DATA_W-1:0] m_axi_wdata;
  logic [AXI_STRB_W-1:0] m_axi_wstrb;
  logic [AXI_ID_W-1:0] m_axi_arid;
  logic [AXI_ADDR_W-1:0] m_axi_araddr;
  logic [AXI_LEN_W-1:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_arlock;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic [TAG_W-1:0] mlp_req_tag;
  logic [MLP_FEAT_W-1:0] mlp_req_feat;
  logic mlp_req_head;

  ftb_top u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (1'bx),
      .paddr_i        ('x),
      .pwdata_i       ('x),
      .pstrb_i        ('x),
      .pprot_i        ('x),
      .pready_o       (pready),
      .prdata_o       (prdata),
      .pslverr_o      (pslverr),
      .m_axi_awid_o   (m_axi_awid),
      .m_axi_awaddr_o (m_axi_awaddr),
      .m_axi_awlen_o  (m_axi_awlen),
      .m_axi_awsize_o (m_axi_awsize),
      .m_axi_awburst_o(m_axi_awburst),
      .m_axi_awlock_o (m_axi_awlock),
      .m_axi_awcache_o(m_axi_awcache),
      .m_axi_awprot_o (m_axi_awprot),
      .m_axi_awvalid_o(m_axi_awvalid),
      .m_axi_awready_i(m_axi_awready),
      .m_axi_wdata_o  (m_axi_wdata),
      .m_axi_wstrb_o  (m_axi_wstrb),
      .m_axi_wlast_o  (m_axi_wlast),
      .m_axi_wvalid_o (m_axi_wvalid),
      .m_axi_wready_i (m_axi_wready),
      .m_axi_bid_i    ('x),
      .m_axi_bresp_i  ('x),
      .m_axi_bvalid_i (m_axi_bvalid),
      .m_axi_bready_o (m_axi_bready),
      .m_axi_arid_o   (m_axi_arid),
      .m_axi_araddr_o (m_axi_araddr),
      .m_axi_arlen_o  (m_axi_arlen),
      .m_axi_arsize_o (m_axi_arsize),
      .m_axi_arburst_o(m_axi_arburst),
      .m_axi_arlock_o (m_axi_arlock),
      .m_axi_arcache_o(m_axi_arcache),
      .m_axi_arprot_o (m_axi_arprot),
      .m_axi_arvalid_o(m_axi_arvalid),
      .m_axi_arready_i(m_axi_arready),
      .m_axi_rid_i    ('x),
      .m_axi_rdata_i  ('x),
      .m_axi_rresp_i  ('x),
      .m_axi_rlast_i  (1'bx),
      .m_axi_rvalid_i (m_axi_rvalid),
      .m_axi_rready_o (m_axi_rready),
      .mlp_req_valid_o(mlp_req_valid),
      .mlp_req_ready_i(mlp_req_ready),
      .mlp_req_tag_o  (mlp_req_tag),
      .mlp_req_feat_o (mlp_req_feat),
      .mlp_req_head_o (mlp_req_head),
      .mlp_rsp_valid_i(mlp_rsp_valid),
      .mlp_rsp_tag_i  ('x),
      .mlp_rsp_data_i ('x),
      .irq_o          (irq)
  );

  // wlast and pslverr are payload, read only with wvalid and pready
  logic [7:0] control;
  assign control = {
    pready,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    mlp_req_valid,
    irq
  };

  int errors = 0;

  task automatic check_known(string phase, int cycle);
    if ($isunknown(control)) begin
      errors++;
      $error(
          "%s, cycle %0d: control outputs %b (pready awvalid wvalid bready arvalid rready mlp_req_valid irq)",
          phase, cycle, control);
    end
  endtask

  initial begin
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    m_axi_awready = 1'b0;
    m_axi_wready = 1'b0;
    m_axi_bvalid = 1'b0;
    m_axi_arready = 1'b0;
    m_axi_rvalid = 1'b0;
    mlp_req_ready = 1'b0;
    mlp_rsp_valid = 1'b0;

    // the reset clears the outputs asynchronously, with no clock edge needed
    #1;
    check_known("reset before the first edge", 0);

    for (int cycle = 1; cycle <= ResetCycles; cycle++) begin
      @(posedge clk);
      #1;
      check_known("in reset", cycle);
    end

    // an idle subordinate answers nothing after reset, so the outputs stay known
    @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 1; cycle <= CheckCycles; cycle++) begin
      @(posedge clk);
      #1;
      check_known("after reset", cycle);
    end

    if (errors == 0) $display("TEST PASSED reset_x");
    else $error("TEST FAILED reset_x, %0d cycles with unknown control outputs", errors);
    $finish;
  end

endmodule
