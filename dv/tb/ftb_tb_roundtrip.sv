module ftb_tb_roundtrip
  import ftb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // ray table
    input logic [NUM_LANES-1:0]                                     admit_i,
    input logic [NUM_LANES-1:0][SLOT_W-LANE_W-1:0]                  admit_index_i,
    input logic [NUM_LANES-1:0]                                     cont_i,
    input logic [NUM_LANES-1:0][SLOT_W-LANE_W-1:0]                  cont_index_i,
    input logic [NUM_LANES-1:0]                                     req_valid_i,
    input logic [NUM_LANES-1:0]                                     req_ready_i,
    input march_req_t [NUM_LANES-1:0]                               req_i,
    input logic [NUM_LANES-1:0]                                     end_valid_i,
    input logic [NUM_LANES-1:0]                                     end_ready_i,
    input seg_end_t [NUM_LANES-1:0]                                 end_i,

    // samples
    input logic    bin_in_valid_i,
    input logic    bin_in_ready_i,
    input sample_t bin_in_i,
    input logic    bin_out_valid_i,
    input logic    bin_out_ready_i,
    input sample_t bin_out_i,
    input logic    enc_issue_i,
    input logic    mlp_req_valid_i,
    input logic    mlp_req_ready_i,
    input tag_t    mlp_req_tag_i,
    input logic    mlp_rsp_valid_i,
    input tag_t    mlp_rsp_tag_i,
    input logic    rb_rd_valid_i,
    input tag_t    rb_rd_tag_i,
    input logic    pick_valid_i,
    input logic    pick_ready_i,
    input pick_t   pick_i,
    input logic    handback_valid_i,
    input handback_t handback_i,

    // encoder window and its causes, as counted
    input logic [APB_DATA_W-1:0] enc_issue_count_i,
    input logic [APB_DATA_W-1:0] enc_window_count_i,
    input logic [4:0][APB_DATA_W-1:0] enc_cause_count_i
);

  localparam int unsigned NumTags = NUM_SLOTS * SEG_MAX;

  typedef enum int {
    PartQueue,
    PartQueueFirst,
    PartWalk,
    PartBin,
    PartEncoder,
    PartMlp,
    PartReorder,
    PartCompositor,
    PartHandBack,
    PartSegment,
    NumParts
  } part_e;

  string part_name[NumParts] = '{
      "marcher request queue, continuations",
      "marcher request queue, first segments",
      "walk, request to segment end",
      "bin dwell",
      "encoder and issue to the MLP",
      "MLP",
      "reorder wait",
      "compositor, pick-up to hand-back",
      "hand-back to next request",
      "segment, marcher take to next request"
  };

  longint unsigned part_count[NumParts];
  longint unsigned part_sum[NumParts];
  longint unsigned part_max[NumParts];

  longint cycle = 0;

  // start stamps, -1 while nothing is timed
  longint req_made[NUM_SLOTS];
  longint req_taken[NUM_SLOTS];
  longint seg_ended[NUM_SLOTS];
  longint last_handback[NUM_SLOTS];
  longint picked[NUM_SLOTS];
  longint bin_entered[NumTags];
  longint enc_entered[NumTags];
  longint mlp_issued[NumTags];
  longint mlp_returned[NumTags];

  function automatic void record(part_e part, longint start);
    longint unsigned span;
    if (start < 0) return;
    span = longint'(cycle - start);
    part_count[part]++;
    part_sum[part] += span;
    if (span > part_max[part]) part_max[part] = span;
  endfunction

  function automatic int tag_index(logic [SLOT_W-1:0] slot, logic [IDX_W-1:0] idx);
    return int'({slot, idx});
  endfunction

  function automatic int slot_of(int lane, logic [SLOT_W-LANE_W-1:0] index);
    return int'({index, LANE_W'(lane)});
  endfunction

  task automatic forget();
    foreach (req_made[s]) begin
      req_made[s] = -1;
      req_taken[s] = -1;
      seg_ended[s] = -1;
      last_handback[s] = -1;
      picked[s] = -1;
    end
    foreach (bin_entered[t]) begin
      bin_entered[t] = -1;
      enc_entered[t] = -1;
      mlp_issued[t] = -1;
      mlp_returned[t] = -1;
    end
  endtask

  initial begin
    foreach (part_count[p]) begin
      part_count[p] = 0;
      part_sum[p] = 0;
      part_max[p] = 0;
    end
    forget();
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forget();
    end else begin
      cycle++;

      // requests, from the ray table's queues to the marcher and back
      for (int k = 0; k < NUM_LANES; k++) begin
        if (admit_i[k]) begin
          automatic int s = slot_of(k, admit_index_i[k]);
          req_made[s] = cycle;
        end
        if (cont_i[k]) begin
          automatic int s = slot_of(k, cont_index_i[k]);
          automatic longint ready = (seg_ended[s] > last_handback[s]) ? seg_ended[s] : last_handback[s];
          record(PartHandBack, ready);
          record(PartSegment, req_taken[s]);
          req_made[s] = cycle;
        end
        if (req_valid_i[k] && req_ready_i[k]) begin
          automatic int s = int'(req_i[k].slot);
          record(req_i[k].first ? PartQueueFirst : PartQueue, req_made[s]);
          req_taken[s] = cycle;
          seg_ended[s] = -1;
          last_handback[s] = -1;
        end
        if (end_valid_i[k] && end_ready_i[k]) begin
          automatic int s = int'(end_i[k].slot);
          record(PartWalk, req_taken[s]);
          seg_ended[s] = cycle;
        end
      end

      // samples
      // a tag of a squashed sample keeps its later stamps, so every stage clears them afresh
      if (bin_in_valid_i && bin_in_ready_i) begin
        automatic int t = tag_index(bin_in_i.slot, bin_in_i.idx);
        bin_entered[t]  = cycle;
        enc_entered[t]  = -1;
        mlp_issued[t]   = -1;
        mlp_returned[t] = -1;
      end
      if (bin_out_valid_i && bin_out_ready_i) begin
        automatic int t = tag_index(bin_out_i.slot, bin_out_i.idx);
        record(PartBin, bin_entered[t]);
        bin_entered[t] = -1;
        enc_entered[t] = enc_issue_i ? cycle : -1;
      end
      if (mlp_req_valid_i && mlp_req_ready_i) begin
        automatic int t = tag_index(mlp_req_tag_i.slot, mlp_req_tag_i.idx);
        record(PartEncoder, enc_entered[t]);
        enc_entered[t]  = -1;
        mlp_issued[t]   = cycle;
        mlp_returned[t] = -1;
      end
      if (mlp_rsp_valid_i) begin
        automatic int t = tag_index(mlp_rsp_tag_i.slot, mlp_rsp_tag_i.idx);
        record(PartMlp, mlp_issued[t]);
        mlp_issued[t]   = -1;
        mlp_returned[t] = cycle;
      end
      if (rb_rd_valid_i) begin
        automatic int t = tag_index(rb_rd_tag_i.slot, rb_rd_tag_i.idx);
        if (mlp_returned[t] >= 0) begin
          record(PartReorder, mlp_returned[t]);
          mlp_returned[t] = -1;
        end
      end

      // compositing runs
      if (pick_valid_i && pick_ready_i) begin
        picked[int'(pick_i.slot)] = cycle;
      end
      if (handback_valid_i) begin
        automatic int s = int'(handback_i.slot);
        record(PartCompositor, picked[s]);
        picked[s] = -1;
        last_handback[s] = cycle;
      end
    end
  end

  final begin
    if (part_count[PartQueueFirst] != 0) begin
      $display("ROUNDTRIP %-36s %10s %10s %8s", "part", "count", "mean", "max");
      for (int p = 0; p < NumParts; p++) begin
        $display("ROUNDTRIP %-36s %10d %10.1f %8d", part_name[p], part_count[p],
                 (part_count[p] == 0) ? 0.0 : real'(part_sum[p]) / real'(part_count[p]), part_max[p]);
      end
      $display("ROUNDTRIP encoder window %0d cycles: issue %0d, kill %0d, held %0d, gap %0d, open %0d, empty %0d",
               enc_window_count_i, enc_issue_count_i, enc_cause_count_i[0], enc_cause_count_i[1],
               enc_cause_count_i[2], enc_cause_count_i[3], enc_cause_count_i[4]);
    end
  end

endmodule

bind ftb_top ftb_tb_roundtrip u_roundtrip (
    .clk_i             (clk_i),
    .rst_ni            (rst_sync_n),
    .admit_i           ({
      u_raytable.g_lane[3].u_lane.admit_hit,
      u_raytable.g_lane[2].u_lane.admit_hit,
      u_raytable.g_lane[1].u_lane.admit_hit,
      u_raytable.g_lane[0].u_lane.admit_hit
    }),
    .admit_index_i     ({
      u_raytable.g_lane[3].u_lane.alloc_index_o,
      u_raytable.g_lane[2].u_lane.alloc_index_o,
      u_raytable.g_lane[1].u_lane.alloc_index_o,
      u_raytable.g_lane[0].u_lane.alloc_index_o
    }),
    .cont_i            ({
      u_raytable.g_lane[3].u_lane.cont_push,
      u_raytable.g_lane[2].u_lane.cont_push,
      u_raytable.g_lane[1].u_lane.cont_push,
      u_raytable.g_lane[0].u_lane.cont_push
    }),
    .cont_index_i      ({
      u_raytable.g_lane[3].u_lane.done_index_i,
      u_raytable.g_lane[2].u_lane.done_index_i,
      u_raytable.g_lane[1].u_lane.done_index_i,
      u_raytable.g_lane[0].u_lane.done_index_i
    }),
    .req_valid_i       (march_req_valid),
    .req_ready_i       (march_req_ready),
    .req_i             (march_req),
    .end_valid_i       (seg_end_valid),
    .end_ready_i       (seg_end_ready),
    .end_i             (seg_end),
    .bin_in_valid_i    (march_sample_valid),
    .bin_in_ready_i    (march_sample_ready),
    .bin_in_i          (march_sample),
    .bin_out_valid_i   (bin_sample_valid),
    .bin_out_ready_i   (bin_sample_ready),
    .bin_out_i         (bin_sample),
    .enc_issue_i       (!slot_dead[bin_sample.slot]),
    .mlp_req_valid_i   (mlp_req_valid_o),
    .mlp_req_ready_i   (mlp_req_ready_i),
    .mlp_req_tag_i     (mlp_req_tag_o),
    .mlp_rsp_valid_i   (mlp_rsp_valid_i),
    .mlp_rsp_tag_i     (mlp_rsp_tag_i),
    .rb_rd_valid_i     (rb_rd_valid),
    .rb_rd_tag_i       (rb_rd_tag),
    .pick_valid_i      (pick_valid),
    .pick_ready_i      (pick_ready),
    .pick_i            (pick),
    .handback_valid_i  (handback_valid),
    .handback_i        (handback),
    .enc_issue_count_i (u_job.u_perf.count_q[6]),
    .enc_window_count_i(u_job.u_perf.count_q[7]),
    .enc_cause_count_i ({
      u_job.u_perf.count_q[21],
      u_job.u_perf.count_q[20],
      u_job.u_perf.count_q[19],
      u_job.u_perf.count_q[18],
      u_job.u_perf.count_q[17]
    })
);
