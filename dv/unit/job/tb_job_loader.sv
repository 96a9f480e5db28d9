`timescale 1ns / 1ps

module tb_job_loader;
  import ftb_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  localparam int unsigned CoarseBits = COARSE_DIM * COARSE_DIM * COARSE_DIM;
  localparam int unsigned ImageBursts = 2113;

  logic start;
  logic [AXI_ADDR_W-1:0] base;
  logic busy, done, error;
  logic ar_valid, ar_ready, r_valid, r_ready;
  axi_addr_t ar;
  axi_rdata_t r;
  logic occ_wr_valid, feat_wr_valid;
  occ_wr_t occ_wr;
  feat_wr_t feat_wr;
  occ_box_t box;
  logic writes_pending;

  // feature store behind the loader, read back in the cycle the load reports done
  logic store_read;
  feat_addr_t store_addr;
  feat_data_t store_data;

  ftb_job_loader u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .start_i        (start),
      .base_i         (base),
      .busy_o         (busy),
      .done_o         (done),
      .error_o        (error),
      .writes_pending_o(writes_pending),
      .ar_valid_o     (ar_valid),
      .ar_ready_i     (ar_ready),
      .ar_o           (ar),
      .r_valid_i      (r_valid),
      .r_ready_o      (r_ready),
      .r_i            (r),
      .occ_wr_valid_o (occ_wr_valid),
      .occ_wr_o       (occ_wr),
      .feat_wr_valid_o(feat_wr_valid),
      .feat_wr_o      (feat_wr),
      .occ_box_o      (box)
  );

  ftb_feature_store u_store (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .rd_en_i   (store_read),
      .rd_addr_i (store_addr),
      .rd_data_o (store_data),
      .wr_valid_i(feat_wr_valid),
      .wr_i      (feat_wr)
  );

  // scene memory: the coarse grid of the scenario, anything else random
  logic [CoarseBits-1:0] coarse;
  int unsigned error_beat;
  int unsigned beats_sent;
  int unsigned bursts_seen;
  int unsigned failures = 0;
  axi_addr_t pending[$];
  int unsigned beat_in_burst;

  // the last clean feature beat before any error, and the writes of the load
  bit error_seen;
  bit feat_seen;
  int unsigned feat_level;
  int unsigned feat_index;
  logic [AXI_DATA_W-1:0] feat_data;
  int unsigned occ_writes;
  int unsigned feat_writes;
  bit done_seen;

  function automatic logic [AXI_DATA_W-1:0] beat_data(logic [AXI_ADDR_W-1:0] addr);
    logic [AXI_ADDR_W-1:0] offset = addr - base;
    if (offset < AXI_ADDR_W'(CoarseBits / 8)) return coarse[AXI_DATA_W*(offset/32)+:AXI_DATA_W];
    return {8{$urandom()}};
  endfunction

  always @(negedge clk) begin
    // the manager grants a read only with a credit left
    ar_ready = (pending.size() < AXI_MAX_READS) && (($urandom % 4) != 0);
    r_valid  = 1'b0;
    r        = '0;
    if (pending.size() > 0 && ($urandom % 5) != 0) begin
      r_valid = 1'b1;
      r.data  = beat_data(pending[0].addr + AXI_ADDR_W'(32 * beat_in_burst));
      r.resp  = (beats_sent == error_beat) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      r.last  = beat_in_burst == 32'(pending[0].len);
    end
  end

  always @(posedge clk) begin
    if (rst_n && ar_valid && ar_ready) begin
      pending.push_back(ar);
      bursts_seen <= bursts_seen + 1;
      if (pending.size() > AXI_MAX_READS) fail("more reads outstanding than the manager allows");
    end
    if (rst_n && r_valid && r_ready) begin
      automatic logic [AXI_ADDR_W-1:0] offset = pending[0].addr + AXI_ADDR_W'(32 * beat_in_burst) - base;
      if (r.resp != AXI_RESP_OKAY) error_seen = 1'b1;
      if (!error_seen && offset >= SCENE_FEAT_OFFSET) begin
        feat_seen  = 1'b1;
        feat_level = int'((offset - SCENE_FEAT_OFFSET) / 32) / BANK_ENTRIES;
        feat_index = int'((offset - SCENE_FEAT_OFFSET) / 32) % BANK_ENTRIES;
        feat_data  = r.data;
      end
      beats_sent <= beats_sent + 1;
      if (r.last) begin
        void'(pending.pop_front());
        beat_in_burst <= 0;
      end else begin
        beat_in_burst <= beat_in_burst + 1;
      end
    end
    if (rst_n && busy && !box.empty) fail("box not empty during a load");
    if (rst_n && (occ_wr_valid || feat_wr_valid) && (done || done_seen))
      fail("scene write offered in or after the cycle the load reported done");
    if (rst_n && done) done_seen = 1'b1;
    if (rst_n && occ_wr_valid) occ_writes++;
    if (rst_n && feat_wr_valid) feat_writes++;
  end

  function automatic void fail(string what);
    failures++;
    if (failures < 20) $error("%s", what);
  endfunction

  // inclusive bounds of the set coarse bits, written out plainly
  function automatic occ_box_t expected_box(logic [CoarseBits-1:0] grid);
    occ_box_t result;
    int lo[3] = '{99, 99, 99};
    int hi[3] = '{-1, -1, -1};
    for (int z = 0; z < COARSE_DIM; z++)
      for (int y = 0; y < COARSE_DIM; y++)
        for (int x = 0; x < COARSE_DIM; x++)
          if (grid[x + COARSE_DIM * y + COARSE_DIM * COARSE_DIM * z]) begin
            int c[3] = '{x, y, z};
            for (int i = 0; i < 3; i++) begin
              if (c[i] < lo[i]) lo[i] = c[i];
              if (c[i] > hi[i]) hi[i] = c[i];
            end
          end
    result = '0;
    result.empty = hi[0] < 0;
    if (!result.empty)
      for (int i = 0; i < 3; i++) begin
        result.lo[i] = BOX_W'(lo[i]);
        result.hi[i] = BOX_W'(hi[i]);
      end
    return result;
  endfunction

  task automatic load(string name, int unsigned err_beat);
    occ_box_t want;
    int unsigned waited = 0;
    error_beat = err_beat;
    beats_sent = 0;
    bursts_seen = 0;
    error_seen = 1'b0;
    feat_seen = 1'b0;
    occ_writes = 0;
    feat_writes = 0;
    base = {$urandom(), 12'h000};
    @(negedge clk);
    start = 1'b1;
    done_seen = 1'b0;
    @(negedge clk);
    start = 1'b0;
    while (!done && waited < 400_000) begin
      @(negedge clk);
      waited++;
    end
    if (!done) begin
      fail($sformatf("%s: load did not end", name));
      return;
    end

    // every write has landed by the cycle the load is done, so the store reads the last one back
    if (feat_seen) begin
      store_read = 1'b1;
      store_addr = '0;
      for (int b = 0; b < NUM_BANKS; b++) store_addr[feat_level][b] = BANK_ADDR_W'(feat_index);
      @(negedge clk);
      store_read = 1'b0;
      for (int b = 0; b < NUM_BANKS; b++)
        if (store_data[feat_level][b] !== feat_data[32*b+:32])
          fail($sformatf("%s: level %0d index %0d bank %0d reads 0x%08h in the done cycle, expected 0x%08h",
                         name, feat_level, feat_index, b, store_data[feat_level][b], feat_data[32*b+:32]));
    end else if (err_beat == '1) begin
      fail($sformatf("%s: no feature beat seen", name));
    end
    if (err_beat == '1 && (occ_writes != SCENE_COARSE_BEATS + SCENE_FINE_BEATS
                           || feat_writes != SCENE_FEAT_BEATS))
      fail($sformatf("%s: %0d occupancy and %0d feature writes", name, occ_writes, feat_writes));
    want = (err_beat == '1) ? expected_box(coarse) : '{empty: 1'b1, default: '0};
    if (err_beat == '1 && bursts_seen != ImageBursts)
      fail($sformatf("%s: %0d bursts, expected %0d", name, bursts_seen, ImageBursts));
    if (error != (err_beat != '1)) fail($sformatf("%s: error %0b", name, error));
    repeat (50) begin
      @(negedge clk);
      if (box !== want)
        fail($sformatf("%s: box empty %0b lo %p hi %p, expected empty %0b lo %p hi %p", name, box.empty,
                       box.lo, box.hi, want.empty, want.lo, want.hi));
    end
    $display("%s: empty %0b lo %0d %0d %0d hi %0d %0d %0d", name, box.empty, box.lo[0], box.lo[1],
             box.lo[2], box.hi[0], box.hi[1], box.hi[2]);
  endtask

  function automatic logic [CoarseBits-1:0] sparse(int unsigned per_mille);
    logic [CoarseBits-1:0] grid = '0;
    for (int c = 0; c < CoarseBits; c++) grid[c] = ($urandom % 1000) < per_mille;
    return grid;
  endfunction

  initial begin
    start = 1'b0;
    base  = '0;
    store_read = 1'b0;
    store_addr = '0;
    done_seen = 1'b0;
    error_beat = '1;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    if (!box.empty) fail("box not empty after reset");

    coarse = sparse(20);
    load("sparse", '1);
    coarse = '0;
    load("empty grid", '1);
    for (int k = 0; k < 4; k++) begin
      coarse = '0;
      coarse[$urandom % CoarseBits] = 1'b1;
      load($sformatf("one cell %0d", k), '1);
    end
    coarse = '1;
    load("full grid", '1);
    coarse = '0;
    coarse[0] = 1'b1;
    coarse[CoarseBits-1] = 1'b1;
    load("two corners", '1);
    coarse = sparse(1);
    load("very sparse", '1);
    load("error in the coarse grid", 5);
    coarse = sparse(3);
    load("error after the coarse grid", 700);
    load("error in the feature tables", SCENE_COARSE_BEATS + SCENE_FINE_BEATS + 3000);
    load("clean again", '1);

    if (failures == 0) $display("PASS tb_job_loader");
    else $error("FAIL tb_job_loader: %0d failures", failures);
    $finish;
  end

endmodule
