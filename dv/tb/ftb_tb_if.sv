`timescale 1ns / 1ps

interface ftb_apb_if (input logic clk);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0]  pstrb;
  logic [2:0]  pprot;
  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;
endinterface

interface ftb_axi_if (input logic clk);
  // write address
  logic [3:0]   awid;
  logic [39:0]  awaddr;
  logic [7:0]   awlen;
  logic [2:0]   awsize;
  logic [1:0]   awburst;
  logic         awlock;
  logic [3:0]   awcache;
  logic [2:0]   awprot;
  logic         awvalid;
  logic         awready;

  // write data
  logic [255:0] wdata;
  logic [31:0]  wstrb;
  logic         wlast;
  logic         wvalid;
  logic         wready;

  // write response
  logic [3:0]   bid;
  logic [1:0]   bresp;
  logic         bvalid;
  logic         bready;

  // read address
  logic [3:0]   arid;
  logic [39:0]  araddr;
  logic [7:0]   arlen;
  logic [2:0]   arsize;
  logic [1:0]   arburst;
  logic         arlock;
  logic [3:0]   arcache;
  logic [2:0]   arprot;
  logic         arvalid;
  logic         arready;

  // read data
  logic [3:0]   rid;
  logic [255:0] rdata;
  logic [1:0]   rresp;
  logic         rlast;
  logic         rvalid;
  logic         rready;
endinterface

interface ftb_mlp_if (input logic clk);
  logic         req_valid;
  logic         req_ready;
  logic [12:0]  req_tag;
  logic [511:0] req_feat;
  logic         req_head;
  logic         rsp_valid;
  logic [12:0]  rsp_tag;
  logic [63:0]  rsp_data;
endinterface

interface ftb_ctl_if (input logic clk);
  // rst_req_n goes through a flop, rst_async_n reaches rst_ni directly
  logic        rst_req_n;
  logic        rst_async_n;
  logic        rst_n;
  logic        irq;
  longint unsigned cycle;
  // cycles since rst_n was last seen low at a sample point, saturating
  int unsigned since_reset;
endinterface
