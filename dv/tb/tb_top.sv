`timescale 1ns / 1ps

module tb_top;

  import ftb_pkg::*;
  import ftb_tb_pkg::*;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  ftb_apb_if apb_if (.clk(clk));
  ftb_axi_if axi_if (.clk(clk));
  ftb_mlp_if mlp_if (.clk(clk));
  ftb_ctl_if ctl_if (.clk(clk));

  // reset from a flop on clk, so the MLP neighbor sees a timed drop of the request valid
  logic rst_q;
  initial rst_q = 1'b1;
  always @(posedge clk) rst_q <= ctl_if.rst_req_n;
  assign ctl_if.rst_n = rst_q & ctl_if.rst_async_n;

  // a falling reset edge before the first clock, so no flop keeps its random start value
  initial begin
    ctl_if.rst_req_n   = 1'b0;
    ctl_if.rst_async_n = 1'b1;
    ctl_if.cycle       = 0;
    ctl_if.since_reset = 0;
    #1 ctl_if.rst_async_n = 1'b0;
    #1 ctl_if.rst_async_n = 1'b1;
  end

  always @(posedge clk) ctl_if.cycle <= ctl_if.cycle + 1;

  // the MLP request valid may move only at a rising edge while the MLP keeps
  // running, which holds only if rst_ni is asserted from a clock flop
  realtime last_edge = 0;
  always @(posedge clk) last_edge = $realtime;
  always @(mlp_if.req_valid) begin
    if ($realtime > 0 && $realtime != last_edge && ctl_if.rst_async_n === 1'b1)
      $error("mlp_req_valid_o moved at %0t, away from a clock edge, while the MLP keeps running", $realtime);
  end

  // reset age, updated one unit ahead of the sample point so that every reader sees it
  always @(negedge clk) begin
    #(SAMPLE_DELAY - 1);
    if (ctl_if.rst_n !== 1'b1) ctl_if.since_reset = 0;
    else if (ctl_if.since_reset < 32'hFFFF_0000) ctl_if.since_reset = ctl_if.since_reset + 1;
  end

  ftb_top u_dut (
    .clk_i          (clk),
    .rst_ni         (ctl_if.rst_n),
    .psel_i         (apb_if.psel),
    .penable_i      (apb_if.penable),
    .pwrite_i       (apb_if.pwrite),
    .paddr_i        (apb_if.paddr),
    .pwdata_i       (apb_if.pwdata),
    .pstrb_i        (apb_if.pstrb),
    .pprot_i        (apb_if.pprot),
    .pready_o       (apb_if.pready),
    .prdata_o       (apb_if.prdata),
    .pslverr_o      (apb_if.pslverr),
    .m_axi_awid_o   (axi_if.awid),
    .m_axi_awaddr_o (axi_if.awaddr),
    .m_axi_awlen_o  (axi_if.awlen),
    .m_axi_awsize_o (axi_if.awsize),
    .m_axi_awburst_o(axi_if.awburst),
    .m_axi_awlock_o (axi_if.awlock),
    .m_axi_awcache_o(axi_if.awcache),
    .m_axi_awprot_o (axi_if.awprot),
    .m_axi_awvalid_o(axi_if.awvalid),
    .m_axi_awready_i(axi_if.awready),
    .m_axi_wdata_o  (axi_if.wdata),
    .m_axi_wstrb_o  (axi_if.wstrb),
    .m_axi_wlast_o  (axi_if.wlast),
    .m_axi_wvalid_o (axi_if.wvalid),
    .m_axi_wready_i (axi_if.wready),
    .m_axi_bid_i    (axi_if.bid),
    .m_axi_bresp_i  (axi_if.bresp),
    .m_axi_bvalid_i (axi_if.bvalid),
    .m_axi_bready_o (axi_if.bready),
    .m_axi_arid_o   (axi_if.arid),
    .m_axi_araddr_o (axi_if.araddr),
    .m_axi_arlen_o  (axi_if.arlen),
    .m_axi_arsize_o (axi_if.arsize),
    .m_axi_arburst_o(axi_if.arburst),
    .m_axi_arlock_o (axi_if.arlock),
    .m_axi_arcache_o(axi_if.arcache),
    .m_axi_arprot_o (axi_if.arprot),
    .m_axi_arvalid_o(axi_if.arvalid),
    .m_axi_arready_i(axi_if.arready),
    .m_axi_rid_i    (axi_if.rid),
    .m_axi_rdata_i  (axi_if.rdata),
    .m_axi_rresp_i  (axi_if.rresp),
    .m_axi_rlast_i  (axi_if.rlast),
    .m_axi_rvalid_i (axi_if.rvalid),
    .m_axi_rready_o (axi_if.rready),
    .mlp_req_valid_o(mlp_if.req_valid),
    .mlp_req_ready_i(mlp_if.req_ready),
    .mlp_req_tag_o  (mlp_if.req_tag),
    .mlp_req_feat_o (mlp_if.req_feat),
    .mlp_req_head_o (mlp_if.req_head),
    .mlp_rsp_valid_i(mlp_if.rsp_valid),
    .mlp_rsp_tag_i  (mlp_if.rsp_tag),
    .mlp_rsp_data_i (mlp_if.rsp_data),
    .irq_o          (ctl_if.irq)
  );

  ftb_env            env;
  ftb_tests          tests;
  ftb_hint_err_tests hint_tests;
  ftb_hint_race_tests race_tests;
  ftb_prop_tests     prop_tests;

  initial begin
    string test_name;
    longint unsigned watchdog;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "reg_access";
    env = new(ctl_if, apb_if, axi_if, mlp_if);
    tests = new(env);
    hint_tests = new(env);
    race_tests = new(env);
    prop_tests = new(env);
    if (race_tests.owns(test_name)) hint_tests = race_tests;
    if (prop_tests.owns(test_name)) hint_tests = prop_tests;
    if (hint_tests.owns(test_name)) env.watchdog_cycles = hint_tests.watchdog(test_name);
    else if (test_name == "fov_r1all") env.watchdog_cycles = 64'd12_000_000;
    else if (test_name == "frame_content" || test_name == "frame_content_b" || test_name == "frame_fov_content" ||
             test_name == "frame_int8_content")
      env.watchdog_cycles = 64'd8_000_000;
    else env.watchdog_cycles = 64'd4_000_000;
    if ($value$plusargs("WATCHDOG=%d", watchdog)) env.watchdog_cycles = watchdog;
    env.start();
    if (hint_tests.owns(test_name)) hint_tests.run_hint(test_name);
    else tests.run(test_name);
  end

endmodule
