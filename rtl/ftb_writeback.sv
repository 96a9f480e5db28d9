`include "ftb_assert.svh"

module ftb_writeback
  import ftb_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    input frame_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       frame_start_i,

    input logic       tile_open_valid_i,
    input tile_open_t tile_open_i,

    // pixels
    input  logic   [NUM_LANES-1:0] const_px_valid_i,
    output logic   [NUM_LANES-1:0] const_px_ready_o,
    input  pixel_t [NUM_LANES-1:0] const_px_i,
    input  logic                   fin_px_valid_i,
    output logic                   fin_px_ready_o,
    input  pixel_t                 fin_px_i,

    // tile events
    output logic             ctx_free_valid_o,
    output logic [CTX_W-1:0] ctx_free_o,
    output logic             tile_done_o,
    output logic             write_error_o,
    output logic             hint_write_error_o,

    // axi write client
    output logic             aw_valid_o,
    input  logic             aw_ready_i,
    output axi_addr_t        aw_o,
    output logic             w_valid_o,
    input  logic             w_ready_i,
    output axi_wdata_t       w_o,
    input  logic             b_valid_i,
    output logic             b_ready_o,
    input  logic       [1:0] b_resp_i
);

  localparam int unsigned LaneW = $clog2(NUM_LANES);
  localparam int unsigned EntryW = PIX_W - LaneW;
  localparam int unsigned BankDepth = NUM_CTX * (TILE_PIXELS / NUM_LANES);
  localparam int unsigned BankAddrW = CTX_W + EntryW;
  localparam int unsigned BankW = 4 * FP16_W + DEPTH_W + HINT_W;
  localparam int unsigned PixCountW = PIX_W + 1;

  // tile of each context
  tile_open_t [NUM_CTX-1:0] tile_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tile_q <= '0;
    end else if (tile_open_valid_i) begin
      tile_q[tile_open_i.ctx] <= tile_open_i;
    end
  end

  // per-lane pixel stage; a finalized pixel goes ahead of a constant one because the
  // finalize pipeline runs on credits and must not back up, and a constant pixel that
  // loses its bank waits in a hold register, so that the constant ready comes from a flop
  logic   [NUM_LANES-1:0] stage_valid_q;
  pixel_t [NUM_LANES-1:0] stage_q;
  logic   [NUM_LANES-1:0] fin_here;
  logic   [NUM_LANES-1:0] hold_valid_q;
  pixel_t [NUM_LANES-1:0] hold_q;
  logic   [NUM_LANES-1:0] const_take;

  assign fin_px_ready_o = 1'b1;

  for (genvar k = 0; k < NUM_LANES; k++) begin : g_lane_queue
    assign fin_here[k] = fin_px_valid_i && (fin_px_i.pix[LaneW-1:0] == LaneW'(k));
    assign const_px_ready_o[k] = !hold_valid_q[k];
    assign const_take[k] = const_px_valid_i[k] && !hold_valid_q[k];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stage_valid_q[k] <= 1'b0;
        hold_valid_q[k]  <= 1'b0;
      end else begin
        stage_valid_q[k] <= fin_here[k] || hold_valid_q[k] || const_take[k];
        hold_valid_q[k]  <= fin_here[k] && (hold_valid_q[k] || const_take[k]);
      end
    end

    always_ff @(posedge clk_i) begin
      if (fin_here[k]) begin
        stage_q[k] <= fin_px_i;
      end else if (hold_valid_q[k]) begin
        stage_q[k] <= hold_q[k];
      end else if (const_take[k]) begin
        stage_q[k] <= const_px_i[k];
      end
      if (fin_here[k] && const_take[k]) begin
        hold_q[k] <= const_px_i[k];
      end
    end
  end

  // tile buffers, one bank per pixel column mod 4
  logic drain_read;
  logic [BankAddrW-1:0] drain_addr;
  logic [NUM_LANES-1:0][BankW-1:0] bank_rdata;

  for (genvar k = 0; k < NUM_LANES; k++) begin : g_bank
    ftb_ram_1r1w #(
        .Depth(BankDepth),
        .Width(BankW)
    ) u_bank (
        .clk_i  (clk_i),
        .re_i   (drain_read),
        .raddr_i(drain_addr),
        .rdata_o(bank_rdata[k]),
        .we_i   (stage_valid_q[k] && !stage_q[k].outside),
        .waddr_i({stage_q[k].ctx, stage_q[k].pix[PIX_W-1:LaneW]}),
        .wdata_i({stage_q[k].hint, stage_q[k].depth, stage_q[k].rgba})
    );
  end

  // pixel counts
  logic [NUM_CTX-1:0][PixCountW-1:0] pix_count_q;
  logic [NUM_CTX-1:0][PixCountW-1:0] pix_count_next;
  logic [NUM_CTX-1:0] full_q;
  logic [NUM_CTX-1:0] queued_q;
  logic ready_push;
  logic [CTX_W-1:0] ready_push_ctx;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      pix_count_next[c] = pix_count_q[c];
      for (int k = 0; k < NUM_LANES; k++) begin
        pix_count_next[c] += PixCountW'(stage_valid_q[k] && (stage_q[k].ctx == CTX_W'(c)));
      end
    end
  end

  always_comb begin
    ready_push = 1'b0;
    ready_push_ctx = '0;
    for (int c = NUM_CTX - 1; c >= 0; c--) begin
      if (full_q[c] && !queued_q[c]) begin
        ready_push = 1'b1;
        ready_push_ctx = CTX_W'(c);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pix_count_q <= '0;
      full_q      <= '0;
      queued_q    <= '0;
    end else if (frame_start_i) begin
      pix_count_q <= '0;
      full_q      <= '0;
      queued_q    <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        pix_count_q[c] <= pix_count_next[c];
        if (32'(pix_count_next[c]) == TILE_PIXELS) begin
          full_q[c] <= 1'b1;
        end
      end
      if (ready_push) begin
        queued_q[ready_push_ctx] <= 1'b1;
      end
      if (tile_open_valid_i) begin
        pix_count_q[tile_open_i.ctx] <= '0;
        full_q[tile_open_i.ctx]      <= 1'b0;
        queued_q[tile_open_i.ctx]    <= 1'b0;
      end
    end
  end

  // full tiles in the order they filled
  logic ready_valid;
  logic ready_pop;
  logic ready_in_ready;
  logic [CTX_W-1:0] ready_ctx;

  ftb_fifo #(
      .Width(CTX_W),
      .Depth(NUM_CTX)
  ) u_ready_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ready_push),
      .in_ready_o (ready_in_ready),
      .in_i       (ready_push_ctx),
      .out_valid_o(ready_valid),
      .out_ready_i(ready_pop),
      .out_o      (ready_ctx),
      .count_o    ()
  );

  tile_open_t ready_tile;

  always_comb begin
    ready_tile = tile_q[ready_ctx];
    ready_tile.ctx = ready_ctx;
  end

  ftb_writeback_drain u_drain (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .frame_start_i     (frame_start_i),
      .width_tiles_i     (cfg_i.width_tiles),
      .height_tiles_i    (cfg_i.height_tiles),
      .rgba_base_i       (cfg_i.rgba_base),
      .depth_base_i      (cfg_i.depth_base),
      .hint_write_i      (cfg_i.hint_write),
      .hint_base_i       (cfg_i.hint_base),
      .ready_valid_i     (ready_valid),
      .ready_pop_o       (ready_pop),
      .ready_tile_i      (ready_tile),
      .bank_read_o       (drain_read),
      .bank_addr_o       (drain_addr),
      .bank_rdata_i      (bank_rdata),
      .ctx_free_valid_o  (ctx_free_valid_o),
      .ctx_free_o        (ctx_free_o),
      .tile_done_o       (tile_done_o),
      .write_error_o     (write_error_o),
      .hint_write_error_o(hint_write_error_o),
      .aw_valid_o        (aw_valid_o),
      .aw_ready_i        (aw_ready_i),
      .aw_o              (aw_o),
      .w_valid_o         (w_valid_o),
      .w_ready_i         (w_ready_i),
      .w_o               (w_o),
      .b_valid_i         (b_valid_i),
      .b_ready_o         (b_ready_o),
      .b_resp_i          (b_resp_i)
  );

  // checks
  for (genvar k = 0; k < NUM_LANES; k++) begin : g_lane_checks
    `FTB_ASSERT_HS(const_px_in_hs, const_px_valid_i[k], const_px_ready_o[k], const_px_i[k])
    `FTB_ASSERT(const_px_lane, const_px_valid_i[k] |-> const_px_i[k].pix[LaneW-1:0] == LaneW'(k))
    `FTB_ASSERT(stage_not_full, stage_valid_q[k] |-> !full_q[stage_q[k].ctx])
    `FTB_ASSERT(hold_lane, hold_valid_q[k] |-> hold_q[k].pix[LaneW-1:0] == LaneW'(k))
  end

  `FTB_ASSERT(fin_px_inside, fin_px_valid_i |-> !fin_px_i.outside)

  `FTB_ASSERT(ready_room, ready_push |-> ready_in_ready)
  `FTB_ASSERT(ctx_free_drained, ctx_free_valid_o |-> queued_q[ctx_free_o])
  `FTB_ASSERT_KNOWN(const_px_ready_known, const_px_ready_o)

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx_checks
    `FTB_ASSERT(pixel_count_bound, 32'(pix_count_q[c]) <= TILE_PIXELS)
  end

`ifndef FTB_NO_ASSERT
  // pixels already in each tile, kept for the checks only
  logic [NUM_CTX-1:0][TILE_PIXELS-1:0] written_q;
  logic [NUM_CTX-1:0] opened_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
      opened_q  <= '0;
    end else begin
      for (int k = 0; k < NUM_LANES; k++) begin
        if (stage_valid_q[k]) begin
          written_q[stage_q[k].ctx][stage_q[k].pix] <= 1'b1;
        end
      end
      if (tile_open_valid_i) begin
        written_q[tile_open_i.ctx] <= '0;
        opened_q[tile_open_i.ctx]  <= 1'b1;
      end
    end
  end

  for (genvar k = 0; k < NUM_LANES; k++) begin : g_write_checks
    `FTB_ASSERT(pixel_once, stage_valid_q[k] |-> !written_q[stage_q[k].ctx][stage_q[k].pix])
    `FTB_ASSERT(pixel_opened, stage_valid_q[k] |-> opened_q[stage_q[k].ctx])
    for (genvar j = 0; j < k; j++) begin : g_pair
      `FTB_ASSERT(pixel_once_pair,
                  !(stage_valid_q[k] && stage_valid_q[j]
          && stage_q[k].ctx == stage_q[j].ctx && stage_q[k].pix == stage_q[j].pix))
    end
  end
`endif

endmodule
