`include "ftb_assert.svh"

module ftb_job_loader
  import ftb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                  start_i,
    input  logic [AXI_ADDR_W-1:0] base_i,
    output logic                  busy_o,
    output logic                  done_o,
    output logic                  error_o,
    output logic                  writes_pending_o,

    output logic       ar_valid_o,
    input  logic       ar_ready_i,
    output axi_addr_t  ar_o,
    input  logic       r_valid_i,
    output logic       r_ready_o,
    input  axi_rdata_t r_i,

    output logic     occ_wr_valid_o,
    output occ_wr_t  occ_wr_o,
    output logic     feat_wr_valid_o,
    output feat_wr_t feat_wr_o,

    output occ_box_t occ_box_o
);

  localparam int unsigned BURSTS_COARSE = SCENE_COARSE_BEATS / SCENE_BURST_BEATS;
  localparam int unsigned BURSTS_FINE = SCENE_FINE_BEATS / SCENE_BURST_BEATS;
  localparam int unsigned BURSTS_FEAT = SCENE_FEAT_BEATS / SCENE_BURST_BEATS;
  localparam int unsigned BURSTS_TOTAL = BURSTS_COARSE + BURSTS_FINE + BURSTS_FEAT;
  localparam int unsigned BURST_W = $clog2(BURSTS_TOTAL + 1);
  localparam int unsigned BURST_BYTES = SCENE_BURST_BEATS * AXI_DATA_W / 8;
  localparam int unsigned OUTSTANDING_W = $clog2(AXI_MAX_READS + 1);
  localparam int unsigned FEAT_INDEX_W = LEVEL_W + BANK_ADDR_W;

  // address steps between consecutive bursts
  localparam logic [AXI_ADDR_W-1:0] STEP_BURST = AXI_ADDR_W'(BURST_BYTES);
  localparam logic [AXI_ADDR_W-1:0] STEP_TO_FINE = SCENE_FINE_OFFSET
      - SCENE_COARSE_OFFSET - AXI_ADDR_W'(32'((BURSTS_COARSE - 1) * BURST_BYTES));
  localparam logic [AXI_ADDR_W-1:0] STEP_TO_FEAT = SCENE_FEAT_OFFSET
      - SCENE_FINE_OFFSET - AXI_ADDR_W'(32'((BURSTS_FINE - 1) * BURST_BYTES));

  typedef enum logic [1:0] {
    RegionCoarse,
    RegionFine,
    RegionFeat
  } region_e;

  logic busy_q;
  logic error_q;

  // address issue
  logic ar_valid_q;
  logic [AXI_ADDR_W-1:0] ar_addr_q;
  logic [BURST_W-1:0] issued_q;
  logic ar_handshake;
  logic issue_more;
  logic [AXI_ADDR_W-1:0] ar_step;
  logic [OUTSTANDING_W-1:0] outstanding_q;

  // beat placement
  logic r_handshake;
  logic beat_ok;
  logic beat_error;
  region_e region_q;
  logic [FEAT_INDEX_W-1:0] beat_index_q;
  logic finished;

  // write strobes
  logic occ_valid_q;
  logic feat_valid_q;
  logic wr_fine_q;
  logic [FEAT_INDEX_W-1:0] wr_index_q;
  logic [AXI_DATA_W-1:0] wr_data_q;
  logic feat_landing_q;
  logic writes_pending;

  // occupied box
  logic [COARSE_DIM-1:0] plane_rows;
  logic [COARSE_DIM-1:0] plane_cols;
  logic plane_valid_q;
  logic [COARSE_DIM-1:0] plane_rows_q;
  logic [COARSE_DIM-1:0] plane_cols_q;
  logic [BOX_W-1:0] plane_z_q;
  occ_box_t plane_box;
  occ_box_t box_acc_q;
  occ_box_t box_q;

  assign r_ready_o = 1'b1;
  assign r_handshake = r_valid_i && r_ready_o;
  assign beat_error = r_handshake && busy_q && (r_i.resp != AXI_RESP_OKAY);
  assign beat_ok = r_handshake && busy_q && !error_q && (r_i.resp == AXI_RESP_OKAY);
  assign ar_handshake = ar_valid_q && ar_ready_i;

  // stop issuing at the first error, the burst on offer still goes out
  assign issue_more = busy_q && !error_q && !beat_error && (32'(issued_q) < BURSTS_TOTAL);

  always_comb begin
    ar_step = STEP_BURST;
    if (32'(issued_q) == BURSTS_COARSE) begin
      ar_step = STEP_TO_FINE;
    end else if (32'(issued_q) == BURSTS_COARSE + BURSTS_FINE) begin
      ar_step = STEP_TO_FEAT;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_addr_q  <= '0;
      issued_q   <= '0;
    end else begin
      if (start_i) begin
        ar_valid_q <= 1'b1;
        ar_addr_q  <= base_i + SCENE_COARSE_OFFSET;
        issued_q   <= BURST_W'(1);
      end else if (!ar_valid_q || ar_ready_i) begin
        ar_valid_q <= issue_more;
        if (issue_more) begin
          ar_addr_q <= ar_addr_q + ar_step;
          issued_q  <= issued_q + 1'b1;
        end
      end
    end
  end

  assign ar_valid_o = ar_valid_q;
  assign ar_o.addr  = ar_addr_q;
  assign ar_o.len   = AXI_LEN_W'(SCENE_BURST_BEATS - 1);

  // bursts from the address handshake to their last beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + OUTSTANDING_W'(ar_handshake)
          - OUTSTANDING_W'(r_handshake && r_i.last);
    end
  end

  // the load ends only once its last write has landed, so that a frame accepted after it
  // never depends on its own latency to read behind that write
  assign finished = busy_q && !ar_valid_q && (outstanding_q == '0)
      && (error_q || (32'(issued_q) == BURSTS_TOTAL)) && !writes_pending;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      error_q <= 1'b0;
    end else begin
      if (start_i) begin
        busy_q  <= 1'b1;
        error_q <= 1'b0;
      end else if (finished) begin
        busy_q <= 1'b0;
      end else if (beat_error) begin
        error_q <= 1'b1;
      end
    end
  end

  assign busy_o = busy_q;
  assign writes_pending_o = writes_pending;
  assign done_o = finished;
  assign error_o = error_q;

  // beats arrive in address order, one counter walks the three regions
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      region_q     <= RegionCoarse;
      beat_index_q <= '0;
    end else begin
      if (start_i) begin
        region_q     <= RegionCoarse;
        beat_index_q <= '0;
      end else if (beat_ok) begin
        unique case (region_q)
          RegionCoarse: begin
            if (32'(beat_index_q) == SCENE_COARSE_BEATS - 1) begin
              region_q     <= RegionFine;
              beat_index_q <= '0;
            end else begin
              beat_index_q <= beat_index_q + 1'b1;
            end
          end
          RegionFine: begin
            if (32'(beat_index_q) == SCENE_FINE_BEATS - 1) begin
              region_q     <= RegionFeat;
              beat_index_q <= '0;
            end else begin
              beat_index_q <= beat_index_q + 1'b1;
            end
          end
          default: begin
            beat_index_q <= beat_index_q + 1'b1;
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occ_valid_q    <= 1'b0;
      feat_valid_q   <= 1'b0;
      feat_landing_q <= 1'b0;
    end else begin
      occ_valid_q    <= beat_ok && (region_q != RegionFeat);
      feat_valid_q   <= beat_ok && (region_q == RegionFeat);
      feat_landing_q <= feat_valid_q;
    end
  end

  // An occupancy write lands in the cycle it is offered. A feature write waits one cycle in
  // the feature store's level copies and lands at the end of the next, which feat_landing_q
  // follows.
  assign writes_pending = occ_valid_q || feat_valid_q || feat_landing_q;

  always_ff @(posedge clk_i) begin
    if (beat_ok) begin
      wr_fine_q  <= region_q == RegionFine;
      wr_index_q <= beat_index_q;
      wr_data_q  <= r_i.data;
    end
  end

  assign occ_wr_valid_o = occ_valid_q;
  assign occ_wr_o.fine  = wr_fine_q;
  assign occ_wr_o.addr  = OCC_ADDR_W'(wr_index_q);
  assign occ_wr_o.data  = wr_data_q;

  // occupied box: rows and columns of one z plane, then the bounds
  always_comb begin
    plane_rows = '0;
    plane_cols = '0;
    for (int y = 0; y < COARSE_DIM; y++) begin
      for (int x = 0; x < COARSE_DIM; x++) begin
        plane_rows[y] = plane_rows[y] | wr_data_q[COARSE_DIM*y+x];
        plane_cols[x] = plane_cols[x] | wr_data_q[COARSE_DIM*y+x];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plane_valid_q <= 1'b0;
    end else begin
      plane_valid_q <= occ_valid_q && !wr_fine_q && !start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (occ_valid_q && !wr_fine_q) begin
      plane_rows_q <= plane_rows;
      plane_cols_q <= plane_cols;
      plane_z_q    <= BOX_W'(wr_index_q);
    end
  end

  function automatic logic [BOX_W-1:0] lowest_set(logic [COARSE_DIM-1:0] bits);
    lowest_set = '0;
    for (int i = COARSE_DIM - 1; i >= 0; i--) begin
      if (bits[i]) begin
        lowest_set = BOX_W'(i);
      end
    end
  endfunction

  function automatic logic [BOX_W-1:0] highest_set(logic [COARSE_DIM-1:0] bits);
    highest_set = '0;
    for (int i = 0; i < COARSE_DIM; i++) begin
      if (bits[i]) begin
        highest_set = BOX_W'(i);
      end
    end
  endfunction

  always_comb begin
    plane_box.empty = !(|plane_rows_q);
    plane_box.lo[0] = lowest_set(plane_cols_q);
    plane_box.hi[0] = highest_set(plane_cols_q);
    plane_box.lo[1] = lowest_set(plane_rows_q);
    plane_box.hi[1] = highest_set(plane_rows_q);
    plane_box.lo[2] = plane_z_q;
    plane_box.hi[2] = plane_z_q;
  end

  // planes arrive in increasing z, so the first occupied one gives lo z and the last hi z
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      box_acc_q <= '{empty: 1'b1, default: '0};
    end else if (start_i) begin
      box_acc_q <= '{empty: 1'b1, default: '0};
    end else if (plane_valid_q && !plane_box.empty) begin
      box_acc_q.empty <= 1'b0;
      box_acc_q.hi[2] <= plane_box.hi[2];
      for (int i = 0; i < 3; i++) begin
        if (box_acc_q.empty || (plane_box.lo[i] < box_acc_q.lo[i])) begin
          box_acc_q.lo[i] <= plane_box.lo[i];
        end
        if ((i < 2) && (box_acc_q.empty || (plane_box.hi[i] > box_acc_q.hi[i]))) begin
          box_acc_q.hi[i] <= plane_box.hi[i];
        end
      end
    end
  end

  // the box of the last clean load, empty from a load's start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      box_q <= '{empty: 1'b1, default: '0};
    end else if (start_i) begin
      box_q <= '{empty: 1'b1, default: '0};
    end else if (finished && !error_q) begin
      box_q <= box_acc_q;
    end
  end

  assign occ_box_o = box_q;

  assign feat_wr_valid_o = feat_valid_q;
  assign feat_wr_o.level = wr_index_q[FEAT_INDEX_W-1-:LEVEL_W];
  assign feat_wr_o.index = wr_index_q[BANK_ADDR_W-1:0];
  assign feat_wr_o.data = wr_data_q;

  `FTB_ASSERT_HS(ar_stable, ar_valid_o, ar_ready_i, ar_o)
  `FTB_ASSERT(outstanding_bound, 32'(outstanding_q) <= AXI_MAX_READS)
  `FTB_ASSERT(beat_expected, r_handshake |-> outstanding_q != '0)
  `FTB_ASSERT(no_start_while_busy, start_i |-> !busy_q)
  `FTB_ASSERT(feat_index_range,
              beat_ok && (region_q == RegionFeat) |-> 32'(beat_index_q) < SCENE_FEAT_BEATS)
  `FTB_ASSERT(one_write_strobe, !(occ_wr_valid_o && feat_wr_valid_o))
  `FTB_ASSERT(box_settled_at_finish, finished |-> !plane_valid_q)
  `FTB_ASSERT(writes_only_in_load, writes_pending |-> busy_q)
  `FTB_ASSERT(box_empty_in_load, busy_q |-> occ_box_o.empty)
  `FTB_ASSERT_KNOWN(occ_valid_known, occ_wr_valid_o)
  `FTB_ASSERT_KNOWN(feat_valid_known, feat_wr_valid_o)
  `FTB_COVER(load_error, beat_error)
  `FTB_COVER(load_clean, finished && !error_q)

endmodule
