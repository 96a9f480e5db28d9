`include "ftb_assert.svh"

module ftb_axi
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

  localparam logic [2:0] AXI_SIZE_32B = 3'd5;
  localparam logic [1:0] AXI_BURST_INCR = 2'd1;
  localparam int unsigned READ_CNT_W = $clog2(AXI_MAX_READS + 1);
  localparam int unsigned WRITE_CNT_W = $clog2(AXI_MAX_WRITES + 1);

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    axi_addr_t           ar;
  } ar_entry_t;

  typedef enum logic [1:0] {
    READER_DESC  = 2'd0,
    READER_SCENE = 2'd1,
    READER_HINT  = 2'd2
  } reader_e;

  logic active_q;

  // read address
  logic desc_fit;
  logic scene_fit;
  logic desc_eligible;
  logic scene_eligible;
  logic hint_eligible;
  logic ar_slot_free;
  logic grant_desc;
  logic grant_scene;
  logic grant_hint;
  logic ar_load;
  reader_e last_grant_q;
  logic [READ_CNT_W-1:0] read_credits_q;
  logic ar_slice_ready;
  ar_entry_t ar_in;
  ar_entry_t ar_out;

  // read data
  logic rready_q;
  logic r_valid_q;
  logic [AXI_ID_W-1:0] r_id_q;
  axi_rdata_t r_q;
  logic r_burst_end;

  // write address and data
  logic aw_load;
  logic aw_handshake;
  logic aw_slice_ready;
  axi_addr_t aw_out;
  logic [WRITE_CNT_W-1:0] write_credits_q;
  logic [WRITE_CNT_W-1:0] w_open_q;
  logic w_load;
  logic w_last_load;
  logic w_slice_ready;
  axi_wdata_t w_out;

  // write response
  logic bready_q;
  logic b_valid_q;
  logic [1:0] b_resp_q;
  logic b_fifo_ready;
  logic b_pop;
  logic [$clog2(AXI_MAX_WRITES+1)-1:0] b_fifo_count;
  logic unused_inputs;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // read arbitration, round robin from the client after the last one granted. The hint
  // reader has no buffer here: it reserves room for a burst in its own beat buffer before it
  // asks, and takes every beat in the cycle it arrives.
  assign desc_eligible  = desc_ar_valid_i && desc_fit;
  assign scene_eligible = scene_ar_valid_i && scene_fit;
  assign hint_eligible  = hint_ar_valid_i;
  assign ar_slot_free   = active_q && ar_slice_ready && (32'(read_credits_q) < AXI_MAX_READS);

  always_comb begin
    grant_desc  = 1'b0;
    grant_scene = 1'b0;
    grant_hint  = 1'b0;
    if (ar_slot_free) begin
      unique case (last_grant_q)
        READER_DESC: begin
          grant_scene = scene_eligible;
          grant_hint  = hint_eligible && !scene_eligible;
          grant_desc  = desc_eligible && !scene_eligible && !hint_eligible;
        end
        READER_SCENE: begin
          grant_hint  = hint_eligible;
          grant_desc  = desc_eligible && !hint_eligible;
          grant_scene = scene_eligible && !hint_eligible && !desc_eligible;
        end
        default: begin
          grant_desc  = desc_eligible;
          grant_scene = scene_eligible && !desc_eligible;
          grant_hint  = hint_eligible && !desc_eligible && !scene_eligible;
        end
      endcase
    end
  end

  assign ar_load = grant_desc || grant_scene || grant_hint;

  assign desc_ar_ready_o = grant_desc;
  assign scene_ar_ready_o = grant_scene;
  assign hint_ar_ready_o = grant_hint;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_grant_q <= READER_DESC;
    end else if (ar_load) begin
      last_grant_q <= grant_hint ? READER_HINT : (grant_scene ? READER_SCENE : READER_DESC);
    end
  end

  // read address slice
  always_comb begin
    if (grant_hint) begin
      ar_in.id = AXI_ID_HINT;
      ar_in.ar = hint_ar_i;
    end else if (grant_scene) begin
      ar_in.id = AXI_ID_SCENE;
      ar_in.ar = scene_ar_i;
    end else begin
      ar_in.id = AXI_ID_DESC;
      ar_in.ar = desc_ar_i;
    end
  end

  ftb_axi_slice #(
      .Width($bits(ar_entry_t))
  ) u_ar_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ar_load),
      .in_ready_o (ar_slice_ready),
      .in_i       (ar_in),
      .out_valid_o(m_axi_arvalid_o),
      .out_ready_i(m_axi_arready_i),
      .out_o      (ar_out)
  );

  // a read credit is held from the address load to the last beat
  assign r_burst_end = r_valid_q && r_q.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_credits_q <= '0;
    end else begin
      read_credits_q <= read_credits_q + READ_CNT_W'(ar_load) - READ_CNT_W'(r_burst_end);
    end
  end

  assign m_axi_arid_o    = ar_out.id;
  assign m_axi_araddr_o  = ar_out.ar.addr;
  assign m_axi_arlen_o   = ar_out.ar.len;
  assign m_axi_arsize_o  = AXI_SIZE_32B;
  assign m_axi_arburst_o = AXI_BURST_INCR;
  assign m_axi_arlock_o  = 1'b0;
  assign m_axi_arcache_o = '0;
  assign m_axi_arprot_o  = '0;

  // read data, registered then routed by id
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rready_q  <= 1'b0;
      r_valid_q <= 1'b0;
      r_id_q    <= '0;
    end else begin
      rready_q  <= 1'b1;
      r_valid_q <= m_axi_rvalid_i && rready_q;
      if (m_axi_rvalid_i && rready_q) begin
        r_id_q <= m_axi_rid_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_axi_rvalid_i && rready_q) begin
      r_q.data <= m_axi_rdata_i;
      r_q.resp <= m_axi_rresp_i;
      r_q.last <= m_axi_rlast_i;
    end
  end

  assign m_axi_rready_o = rready_q;

  ftb_axi_rbuf #(
      .Depth(DescBufBeats)
  ) u_desc_buf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .fit_len_i  (desc_ar_i.len),
      .fit_o      (desc_fit),
      .reserve_i  (grant_desc),
      .push_i     (r_valid_q && (r_id_q == AXI_ID_DESC)),
      .push_data_i(r_q),
      .out_valid_o(desc_r_valid_o),
      .out_ready_i(desc_r_ready_i),
      .out_o      (desc_r_o)
  );

  ftb_axi_rbuf #(
      .Depth(SceneBufBeats)
  ) u_scene_buf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .fit_len_i  (scene_ar_i.len),
      .fit_o      (scene_fit),
      .reserve_i  (grant_scene),
      .push_i     (r_valid_q && (r_id_q == AXI_ID_SCENE)),
      .push_data_i(r_q),
      .out_valid_o(scene_r_valid_o),
      .out_ready_i(scene_r_ready_i),
      .out_o      (scene_r_o)
  );

  assign hint_r_valid_o = r_valid_q && (r_id_q == AXI_ID_HINT);
  assign hint_r_o = r_q;

  // write address
  assign pixel_aw_ready_o = active_q && aw_slice_ready && (32'(write_credits_q) < AXI_MAX_WRITES);
  assign aw_load = pixel_aw_valid_i && pixel_aw_ready_o;
  assign aw_handshake = m_axi_awvalid_o && m_axi_awready_i;

  ftb_axi_slice #(
      .Width($bits(axi_addr_t))
  ) u_aw_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (aw_load),
      .in_ready_o (aw_slice_ready),
      .in_i       (pixel_aw_i),
      .out_valid_o(m_axi_awvalid_o),
      .out_ready_i(m_axi_awready_i),
      .out_o      (aw_out)
  );

  // a write credit is held until the response has been passed on, so that the
  // response buffer can never overflow and bready stays high
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_credits_q <= '0;
    end else begin
      write_credits_q <= write_credits_q + WRITE_CNT_W'(aw_load) - WRITE_CNT_W'(b_pop);
    end
  end

  assign m_axi_awid_o = AXI_ID_PIXEL;
  assign m_axi_awaddr_o = aw_out.addr;
  assign m_axi_awlen_o = aw_out.len;
  assign m_axi_awsize_o = AXI_SIZE_32B;
  assign m_axi_awburst_o = AXI_BURST_INCR;
  assign m_axi_awlock_o = 1'b0;
  assign m_axi_awcache_o = '0;
  assign m_axi_awprot_o = '0;

  // write data, only for bursts whose address has been accepted at the port
  assign pixel_w_ready_o = active_q && w_slice_ready && (w_open_q != '0);
  assign w_load = pixel_w_valid_i && pixel_w_ready_o;
  assign w_last_load = w_load && pixel_w_i.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_open_q <= '0;
    end else begin
      w_open_q <= w_open_q + WRITE_CNT_W'(aw_handshake) - WRITE_CNT_W'(w_last_load);
    end
  end

  ftb_axi_slice #(
      .Width($bits(axi_wdata_t))
  ) u_w_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (w_load),
      .in_ready_o (w_slice_ready),
      .in_i       (pixel_w_i),
      .out_valid_o(m_axi_wvalid_o),
      .out_ready_i(m_axi_wready_i),
      .out_o      (w_out)
  );

  assign m_axi_wdata_o = w_out.data;
  assign m_axi_wstrb_o = '1;
  assign m_axi_wlast_o = w_out.last;

  // write response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bready_q  <= 1'b0;
      b_valid_q <= 1'b0;
      b_resp_q  <= '0;
    end else begin
      bready_q  <= 1'b1;
      b_valid_q <= m_axi_bvalid_i && bready_q;
      if (m_axi_bvalid_i && bready_q) begin
        b_resp_q <= m_axi_bresp_i;
      end
    end
  end

  assign m_axi_bready_o = bready_q;

  // responses carry the one write id, the fifo is sized by the credits
  assign unused_inputs = ^{m_axi_bid_i, b_fifo_count};
  assign b_pop = pixel_b_valid_o && pixel_b_ready_i;

  ftb_fifo #(
      .Width(2),
      .Depth(AXI_MAX_WRITES)
  ) u_b_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (b_valid_q),
      .in_ready_o (b_fifo_ready),
      .in_i       (b_resp_q),
      .out_valid_o(pixel_b_valid_o),
      .out_ready_i(pixel_b_ready_i),
      .out_o      (pixel_b_resp_o),
      .count_o    (b_fifo_count)
  );

`ifndef FTB_NO_ASSERT
  // port-level outstanding counts and the burst lengths awaiting their data
  localparam int unsigned LEN_QUEUE_W = $clog2(AXI_MAX_WRITES + 1);
  localparam int unsigned LEN_IDX_W = $clog2(AXI_MAX_WRITES);

  logic [READ_CNT_W:0] reads_outstanding_q;
  logic [WRITE_CNT_W:0] writes_outstanding_q;
  logic [AXI_LEN_W-1:0] len_queue_q[AXI_MAX_WRITES];
  logic [LEN_QUEUE_W-1:0] len_count_q;
  logic [AXI_LEN_W:0] w_beat_q;
  logic w_handshake;
  logic w_last_handshake;
  logic ar_handshake;
  logic r_last_handshake;
  logic b_handshake;

  assign ar_handshake = m_axi_arvalid_o && m_axi_arready_i;
  assign r_last_handshake = m_axi_rvalid_i && m_axi_rready_o && m_axi_rlast_i;
  assign b_handshake = m_axi_bvalid_i && m_axi_bready_o;
  assign w_handshake = m_axi_wvalid_o && m_axi_wready_i;
  assign w_last_handshake = w_handshake && m_axi_wlast_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_outstanding_q  <= '0;
      writes_outstanding_q <= '0;
      len_count_q          <= '0;
      w_beat_q             <= '0;
    end else begin
      reads_outstanding_q <= reads_outstanding_q + (READ_CNT_W + 1)'(ar_handshake)
          - (READ_CNT_W + 1)'(r_last_handshake);
      writes_outstanding_q <= writes_outstanding_q + (WRITE_CNT_W + 1)'(aw_handshake)
          - (WRITE_CNT_W + 1)'(b_handshake);
      if (w_handshake) begin
        w_beat_q <= m_axi_wlast_o ? '0 : w_beat_q + 1'b1;
      end
      if (aw_handshake && !w_last_handshake) begin
        len_queue_q[LEN_IDX_W'(len_count_q)] <= m_axi_awlen_o;
      end else if (w_last_handshake) begin
        for (int i = 0; i < AXI_MAX_WRITES - 1; i++) begin
          len_queue_q[i] <= len_queue_q[i+1];
        end
        if (aw_handshake) begin
          len_queue_q[LEN_IDX_W'(len_count_q-1'b1)] <= m_axi_awlen_o;
        end
      end
      len_count_q <= len_count_q + LEN_QUEUE_W'(aw_handshake) - LEN_QUEUE_W'(w_last_handshake);
    end
  end

  `FTB_ASSERT(read_credits_bound, 32'(read_credits_q) <= AXI_MAX_READS)
  `FTB_ASSERT(write_credits_bound, 32'(write_credits_q) <= AXI_MAX_WRITES)
  `FTB_ASSERT(w_open_bound, 32'(w_open_q) <= AXI_MAX_WRITES)
  `FTB_ASSERT(one_read_grant, $onehot0({grant_desc, grant_scene, grant_hint}))
  `FTB_ASSERT(last_grant_legal, last_grant_q inside {READER_DESC, READER_SCENE, READER_HINT})
  `FTB_ASSERT(hint_beat_taken, hint_r_valid_o |-> hint_r_ready_i)
  `FTB_ASSERT(reads_outstanding_bound, 32'(reads_outstanding_q) <= AXI_MAX_READS)
  `FTB_ASSERT(writes_outstanding_bound, 32'(writes_outstanding_q) <= AXI_MAX_WRITES)
  `FTB_ASSERT(r_beat_expected, m_axi_rvalid_i && m_axi_rready_o |-> reads_outstanding_q != '0)
  `FTB_ASSERT(w_after_aw, m_axi_wvalid_o |-> len_count_q != '0)
  `FTB_ASSERT(w_last_matches_len,
              w_handshake |-> (m_axi_wlast_o == (w_beat_q == (AXI_LEN_W + 1)'(len_queue_q[0]))))
  `FTB_ASSERT(b_accepted, b_valid_q |-> b_fifo_ready)
  `FTB_ASSERT(b_expected, b_handshake |-> writes_outstanding_q != '0)
  `FTB_ASSERT(rready_in_flight, reads_outstanding_q != '0 |-> m_axi_rready_o)
  `FTB_ASSERT(bready_in_flight, writes_outstanding_q != '0 |-> m_axi_bready_o)
`endif

  `FTB_ASSERT_HS(ar_stable, m_axi_arvalid_o, m_axi_arready_i, {m_axi_arid_o, m_axi_araddr_o,
                                                               m_axi_arlen_o})
  `FTB_ASSERT_HS(aw_stable, m_axi_awvalid_o, m_axi_awready_i, {m_axi_awid_o, m_axi_awaddr_o,
                                                               m_axi_awlen_o})
  `FTB_ASSERT_HS(w_stable, m_axi_wvalid_o, m_axi_wready_i, {m_axi_wdata_o, m_axi_wlast_o})
  `FTB_ASSERT_HS(desc_r_stable, desc_r_valid_o, desc_r_ready_i, desc_r_o)
  `FTB_ASSERT_HS(scene_r_stable, scene_r_valid_o, scene_r_ready_i, scene_r_o)
  `FTB_ASSERT_HS(hint_ar_stable, hint_ar_valid_i, hint_ar_ready_o, hint_ar_i)
  `FTB_ASSERT_HS(pixel_b_stable, pixel_b_valid_o, pixel_b_ready_i, pixel_b_resp_o)
  `FTB_ASSERT_KNOWN(arvalid_known, m_axi_arvalid_o)
  `FTB_ASSERT_KNOWN(awvalid_known, m_axi_awvalid_o)
  `FTB_ASSERT_KNOWN(wvalid_known, m_axi_wvalid_o)
  `FTB_COVER(both_readers_wait, desc_eligible && scene_eligible && ar_slot_free)
  `FTB_COVER(three_readers_wait, desc_eligible && scene_eligible && hint_eligible && ar_slot_free)
  `FTB_COVER(read_credits_full, 32'(read_credits_q) == AXI_MAX_READS)
  `FTB_COVER(write_credits_full, 32'(write_credits_q) == AXI_MAX_WRITES)
  `FTB_COVER(ar_slice_full, active_q && !ar_slice_ready)
  `FTB_COVER(aw_slice_full, active_q && !aw_slice_ready)
  `FTB_COVER(w_slice_full, active_q && !w_slice_ready)

endmodule
