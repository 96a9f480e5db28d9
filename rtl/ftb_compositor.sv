`include "ftb_assert.svh"

module ftb_compositor
  import ftb_pkg::*;
#(
    parameter int unsigned NumContexts = 16,
    parameter int unsigned SegMax      = SEG_MAX
) (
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

  localparam int unsigned CtxW = (NumContexts > 1) ? $clog2(NumContexts) : 1;
  localparam int unsigned Channels = 3;
  localparam int unsigned SigmaExpW = 5;
  localparam int unsigned SigmaManW = 10;
  localparam int unsigned SigW = SigmaManW + 1;
  localparam int unsigned ProdW = SigW + FIX_W;
  localparam int unsigned HalfW = FIX_W / 2;
  localparam int unsigned ScaleHiW = ProdW + 5;
  localparam int unsigned ScaleLoW = ProdW + 9;
  localparam int unsigned ScaledW = ProdW + 17;
  localparam int unsigned XW = 22;
  localparam int unsigned XFullW = ScaledW - 14;
  localparam int unsigned PartW = FIX_W + HalfW;
  localparam int unsigned FullW = 2 * FIX_W;
  localparam int unsigned FracBits = 23;

  // log2(e) in Q1.16 split as 23 * 2^12 + 340
  localparam int unsigned Log2eHigh = 23;
  localparam int unsigned Log2eLow = 340;
  localparam int unsigned Log2eSplit = 12;
  localparam int unsigned ShiftBias = 44;
  localparam logic [XW-1:0] XMax = '1;

  // stages of the side line, counted from the cycle after the entry register
  localparam int unsigned SideDepth = 10;
  localparam int unsigned SideAtL0 = 5;
  localparam int unsigned SideAtL3 = 8;
  localparam int unsigned SideAtW = 9;

  typedef struct packed {
    logic             valid;
    logic [CtxW-1:0]  ctx;
    logic             read;
    logic [IDX_W-1:0] idx;
  } issue_t;

  typedef struct packed {
    logic             valid;
    logic [CtxW-1:0]  ctx;
    logic sample;
    logic             handback;
    logic [IDX_W-1:0] idx;
  } token_t;

  typedef struct packed {
    token_t            token;
    logic [FP16_W-1:0] red;
    logic [FP16_W-1:0] green;
    logic [FP16_W-1:0] blue;
    logic [FIX_W-1:0]  t;
  } side_t;

  typedef struct packed {
    logic            valid;
    logic [CtxW-1:0] ctx;
  } acc_load_t;

  // code of a proposal weight against W 2^m, m from 0 to P, at full width
  function automatic prop_count_t count_code(logic [FIX_W-1:0] weight, logic [WMIN_W-1:0] wmin,
                                             logic [PROP_P_W-1:0] p);
    logic [FIX_W+PROP_P_MAX-1:0] bound;
    prop_count_t code;
    code = '0;
    for (int m = 0; m <= PROP_P_MAX; m++) begin
      bound = (FIX_W + PROP_P_MAX)'(wmin) << (WMIN_SHIFT + m);
      if (32'(m) <= 32'(p) && (FIX_W + PROP_P_MAX)'(weight) >= bound) begin
        code = prop_count_t'(m + 1);
      end
    end
    return code;
  endfunction

  function automatic logic [FIX_W-1:0] color_fix(logic [FP16_W-1:0] value);
    logic [SigmaExpW-1:0] exponent;
    logic [    FIX_W+2:0] scaled;
    exponent = value[SigmaManW+:SigmaExpW];
    scaled   = (FIX_W + 3)'({1'b1, value[SigmaManW-1:0]}) << exponent;
    // negative, zero, subnormal and nan give zero, one and above clamp to one
    if (value[FP16_W-1] || exponent == '0 || exponent == '1 && value[SigmaManW-1:0] != '0) begin
      return '0;
    end else if (exponent >= 5'd15) begin
      return ONE_Q1_23;
    end else begin
      return FIX_W'(scaled >> 2);
    end
  endfunction

  // context state
  logic      [     NumContexts-1:0]                          busy_q;
  logic      [     NumContexts-1:0]                          wait_q;
  logic      [     NumContexts-1:0]                          stop_q;
  logic      [     NumContexts-1:0]                          term_q;
  logic      [     NumContexts-1:0][  SLOT_W-1:0]            slot_q;
  logic      [     NumContexts-1:0][   CNT_W-1:0]            start_q;
  logic      [     NumContexts-1:0][   CNT_W-1:0]            read_idx_q;
  logic      [     NumContexts-1:0][   CNT_W-1:0]            count_q;
  logic      [     NumContexts-1:0][   FIX_W-1:0]            trans_q;
  logic      [     NumContexts-1:0][Channels-1:0][FIX_W-1:0] color_q;
  logic      [     NumContexts-1:0][   FIX_W-1:0]            depth_q;
  logic      [     NumContexts-1:0]                          front_found_q;
  logic      [     NumContexts-1:0][  HINT_W-1:0]            front_q;

  logic                                                      alloc;
  logic      [            CtxW-1:0]                          alloc_ctx;
  logic      [     NumContexts-1:0]                          eligible;
  logic                                                      grant_valid;
  logic      [            CtxW-1:0]                          grant_ctx;
  logic                                                      grant_read;
  logic      [     NumContexts-1:0]                          can_read;
  logic      [            CtxW-1:0]                          rr_q;

  issue_t                                                    issue_q;
  issue_t    [ RB_READ_LATENCY-1:0]                          issue_line_q;
  issue_t                                                    returned;
  logic                                                      returned_sample;
  logic                                                      returned_last;
  logic                                                      acc_rd_valid_q;
  logic      [          SLOT_W-1:0]                          acc_rd_slot_q;
  logic      [            CtxW-1:0]                          acc_rd_ctx_q;
  acc_load_t [ACC_READ_LATENCY-1:0]                          acc_line_q;
  acc_load_t                                                 acc_load;

  // datapath registers
  token_t                                                    entry_token_q;
  rb_entry_t                                                 entry_q;
  logic      [           ProdW-1:0]                          a1_prod_q;
  logic      [       SigmaExpW-1:0]                          a1_exp_q;
  logic                                                      a1_opaque_q;
  logic                                                      a1_zero_q;
  logic      [        ScaleHiW-1:0]                          a2_high_q;
  logic      [        ScaleLoW-1:0]                          a2_low_q;
  logic      [       SigmaExpW-1:0]                          a2_exp_q;
  logic                                                      a2_opaque_q;
  logic                                                      a2_zero_q;
  logic      [         ScaledW-1:0]                          a3_scaled_q;
  logic      [       SigmaExpW-1:0]                          a3_exp_q;
  logic                                                      a3_opaque_q;
  logic                                                      a3_zero_q;
  logic      [              XW-1:0]                          x_q;
  logic      [           FIX_W-1:0]                          attenuation;
  logic                                                      floor_x_q;
  logic                                                      floor_a_q;
  logic      [           FIX_W-1:0]                          atten_floored;
  side_t     [       SideDepth-1:0]                          side_q;

  logic      [           FIX_W-1:0]                          l1_trans_q;
  logic      [           FIX_W-1:0]                          l1_atten_q;
  logic                                                      l1_visible_q;
  logic                                                      l2_visible_q;
  logic                                                      l3_visible_q;
  logic                                                      l3_front;
  logic      [           PartW-1:0]                          l2_high_q;
  logic      [           PartW-1:0]                          l2_low_q;
  logic      [           FIX_W-1:0]                          l2_trans_q;
  logic      [           FullW-1:0]                          l2_product;
  logic      [           FIX_W-1:0]                          l3_trans_old_q;
  logic      [           FIX_W-1:0]                          l3_trans_next_q;
  logic                                                      l3_sticky_q;
  logic      [            CtxW-1:0]                          l3_ctx;
  logic                                                      l3_composite;
  logic                                                      l3_terminate;
  logic      [           FIX_W-1:0]                          w_trans_old_q;
  logic      [           FIX_W-1:0]                          w_trans_new_q;
  logic                                                      w_sticky_q;
  logic                                                      w_composite_q;
  logic      [           FIX_W-1:0]                          weight;
  side_t                                                     w_side;

  token_t                                                    m1_token_q;
  logic                                                      m1_composite_q;
  logic      [           FIX_W-1:0]                          m1_weight_q;
  logic      [        Channels-1:0][   FIX_W-1:0]            m1_color_q;
  logic      [           FIX_W-1:0]                          m1_t_q;
  token_t                                                    m2_token_q;
  logic                                                      m2_composite_q;
  logic      [        Channels-1:0][   PartW-1:0]            m2_color_high_q;
  logic      [        Channels-1:0][   PartW-1:0]            m2_color_low_q;
  logic      [           PartW-1:0]                          m2_depth_high_q;
  logic      [           PartW-1:0]                          m2_depth_low_q;
  token_t                                                    acc_token_q;
  logic                                                      acc_composite_q;
  logic      [        Channels-1:0][   FIX_W-1:0]            acc_color_add_q;
  logic      [           FIX_W-1:0]                          acc_depth_add_q;
  logic      [        Channels-1:0][   FIX_W-1:0]            color_final;
  logic      [           FIX_W-1:0]                          depth_final;

  logic                                                      rb_rd_valid_q;
  tag_t                                                      rb_rd_tag_q;
  logic                                                      acc_wr_valid_q;
  acc_wr_t                                                   acc_wr_q;
  logic                                                      handback_valid_q;
  handback_t                                                 handback_q;
  logic                                                      perf_composited_q;

  // pick into the lowest free context
  always_comb begin
    alloc_ctx = '0;
    for (int c = NumContexts - 1; c >= 0; c--) begin
      if (!busy_q[c]) begin
        alloc_ctx = CtxW'(c);
      end
    end
  end

  assign pick_ready_o = !(&busy_q);
  assign alloc = pick_valid_i && pick_ready_o;

  // proposal pass: the pass of each context's segment, the transmittance the loop does not run
  // on, and the codes, with the weight's code on its way to the accumulator stage
  logic         [NumContexts-1:0]            prop_q;
  logic         [NumContexts-1:0][FIX_W-1:0] hold_q;
  prop_counts_t [NumContexts-1:0]            counts_q;
  logic         [      FIX_W-1:0]            trans_loaded;
  logic         [      FIX_W-1:0]            hold_loaded;
  prop_counts_t                              counts_loaded;
  logic                                      prop_front;
  logic                                      l3_prop;
  logic                                      l3_front_pass;
  logic                                      w_propose_q;
  logic                                      m1_propose_q;
  logic                                      m2_propose_q;
  prop_count_t                               m2_code_q;
  logic                                      acc_propose_q;
  prop_count_t                               acc_code_q;
  prop_counts_t                              counts_final;

  // entry read returning this cycle
  assign returned = issue_line_q[RB_READ_LATENCY-1];
  assign returned_sample = returned.valid && returned.read && rb_rd_entry_i.valid
      && !term_q[returned.ctx];

  // the sample at the last index, or before an entry that was not valid at its read, carries the
  // hand-back itself, so that no read is spent on finding the end
  assign returned_last = returned_sample
      && (32'(read_idx_q[returned.ctx]) == SegMax || !rb_rd_entry_i.next_valid);

  // one entry read or hand-back token a cycle, round robin; a context waits one
  // cycle after its read returns so that its samples reach the four-cycle
  // transmittance loop at least four cycles apart
  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      eligible[c] = busy_q[c] && !stop_q[c] && !wait_q[c];
    end
    grant_valid = 1'b0;
    grant_ctx   = '0;
    for (int offset = NumContexts - 1; offset >= 0; offset--) begin
      logic [CtxW-1:0] candidate;
      int unsigned position;
      position  = 32'(rr_q) + 32'(offset);
      candidate = CtxW'((position >= NumContexts) ? position - NumContexts : position);
      if (eligible[candidate]) begin
        grant_valid = 1'b1;
        grant_ctx   = candidate;
      end
    end
    for (int c = 0; c < NumContexts; c++) begin
      can_read[c] = (32'(read_idx_q[c]) < SegMax) && !term_q[c];
    end
    grant_read = can_read[grant_ctx];
  end

  // context control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q     <= '0;
      wait_q     <= '0;
      stop_q     <= '0;
      term_q     <= '0;
      slot_q     <= '0;
      start_q    <= '0;
      read_idx_q <= '0;
      count_q    <= '0;
      rr_q       <= '0;
    end else begin
      for (int c = 0; c < NumContexts; c++) begin
        if (alloc && alloc_ctx == CtxW'(c)) begin
          busy_q[c]     <= 1'b1;
          wait_q[c]     <= 1'b0;
          stop_q[c]     <= 1'b0;
          term_q[c]     <= 1'b0;
          slot_q[c]     <= pick_i.slot;
          start_q[c]    <= pick_i.idx;
          read_idx_q[c] <= pick_i.idx;
          count_q[c]    <= '0;
        end

        if (returned.valid && returned.ctx == CtxW'(c)) begin
          wait_q[c] <= 1'b0;
          if (!returned_sample || returned_last) begin
            stop_q[c] <= 1'b1;
          end
        end

        if (grant_valid && grant_ctx == CtxW'(c)) begin
          wait_q[c] <= 1'b1;
          if (can_read[c]) begin
            read_idx_q[c] <= read_idx_q[c] + 1'b1;
          end else begin
            stop_q[c] <= 1'b1;
          end
        end

        if (l3_composite && l3_ctx == CtxW'(c)) begin
          count_q[c] <= count_q[c] + 1'b1;
        end

        if (l3_terminate && l3_ctx == CtxW'(c)) begin
          term_q[c] <= 1'b1;
        end

        if (acc_token_q.valid && acc_token_q.handback && acc_token_q.ctx == CtxW'(c)) begin
          busy_q[c] <= 1'b0;
        end
      end

      if (grant_valid) begin
        rr_q <= (32'(grant_ctx) == NumContexts - 1) ? '0 : grant_ctx + 1'b1;
      end
    end
  end

  // entry read port and its return line
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rb_rd_valid_q <= 1'b0;
      rb_rd_tag_q   <= '0;
      issue_q       <= '0;
      issue_line_q  <= '0;
    end else begin
      rb_rd_valid_q <= grant_valid && grant_read;
      if (grant_valid && grant_read) begin
        rb_rd_tag_q.slot <= slot_q[grant_ctx];
        rb_rd_tag_q.idx  <= IDX_W'(read_idx_q[grant_ctx]);
      end
      issue_q.valid   <= grant_valid;
      issue_q.ctx     <= grant_ctx;
      issue_q.read    <= grant_read;
      issue_q.idx     <= IDX_W'(read_idx_q[grant_ctx]);
      issue_line_q[0] <= issue_q;
      for (int s = 1; s < RB_READ_LATENCY; s++) begin
        issue_line_q[s] <= issue_line_q[s-1];
      end
    end
  end

  assign rb_rd_valid_o = rb_rd_valid_q;
  assign rb_rd_tag_o   = rb_rd_tag_q;

  // accumulator read at pick
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_rd_valid_q <= 1'b0;
      acc_rd_slot_q  <= '0;
      acc_rd_ctx_q   <= '0;
      acc_line_q     <= '0;
    end else begin
      acc_rd_valid_q <= alloc;
      if (alloc) begin
        acc_rd_slot_q <= pick_i.slot;
        acc_rd_ctx_q  <= alloc_ctx;
      end
      acc_line_q[0].valid <= acc_rd_valid_q;
      acc_line_q[0].ctx   <= acc_rd_ctx_q;
      for (int s = 1; s < ACC_READ_LATENCY; s++) begin
        acc_line_q[s] <= acc_line_q[s-1];
      end
    end
  end

  assign acc_rd_valid_o = acc_rd_valid_q;
  assign acc_rd_slot_o  = acc_rd_slot_q;
  assign acc_load       = acc_line_q[ACC_READ_LATENCY-1];

  // entry register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_token_q <= '0;
    end else begin
      entry_token_q.valid    <= returned.valid;
      entry_token_q.ctx      <= returned.ctx;
      entry_token_q.sample   <= returned_sample;
      entry_token_q.handback <= !returned_sample || returned_last;
      entry_token_q.idx      <= returned.idx;
    end
  end

  always_ff @(posedge clk_i) begin
    if (returned.valid) begin
      entry_q <= rb_rd_entry_i;
    end
  end

  // density times spacing
  always_ff @(posedge clk_i) begin
    logic [FP16_W-1:0]    sigma;
    logic [SigmaExpW-1:0] exponent;
    sigma    = entry_q.result.sigma;
    exponent = sigma[SigmaManW+:SigmaExpW];
    a1_prod_q <= {1'b1, sigma[SigmaManW-1:0]} * entry_q.delta;
    a1_exp_q <= exponent;
    a1_opaque_q <= sigma == 16'h7C00;
    // nan, negative, zero and subnormal sigma carry no density
    a1_zero_q   <= sigma[FP16_W-1] || exponent == '0
        || (exponent == '1 && sigma[SigmaManW-1:0] != '0);
  end

  // scale by log2(e)
  always_ff @(posedge clk_i) begin
    a2_high_q   <= a1_prod_q * Log2eHigh;
    a2_low_q    <= a1_prod_q * Log2eLow;
    a2_exp_q    <= a1_exp_q;
    a2_opaque_q <= a1_opaque_q;
    a2_zero_q   <= a1_zero_q;
  end

  always_ff @(posedge clk_i) begin
    a3_scaled_q <= (ScaledW'(a2_high_q) << Log2eSplit) + ScaledW'(a2_low_q);
    a3_exp_q    <= a2_exp_q;
    a3_opaque_q <= a2_opaque_q;
    a3_zero_q   <= a2_zero_q;
  end

  // exponent alignment to Q6.16 with saturation
  always_ff @(posedge clk_i) begin
    logic [       5:0] distance;
    logic [XFullW-1:0] x_full;
    distance = 6'(ShiftBias) - 6'(a3_exp_q);
    x_full   = XFullW'(a3_scaled_q >> distance);
    if (a3_zero_q) begin
      x_q <= '0;
    end else if (a3_opaque_q || x_full[XFullW-1:XW] != '0) begin
      x_q <= XMax;
    end else begin
      x_q <= x_full[XW-1:0];
    end
  end

  ftb_exp2 u_exp2 (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .x_i   (x_q),
      .a_o   (attenuation)
  );

  // the floor compare runs on the registered x beside the table lookup, and its result replaces
  // the attenuation where it enters the loop, so neither adds to a critical path. An opaque
  // sample saturates x at XMax, which no floor exceeds.
  always_ff @(posedge clk_i) begin
    floor_x_q <= x_q < cfg_i.alpha_floor;
    floor_a_q <= floor_x_q;
  end

  assign atten_floored = floor_a_q ? ONE_Q1_23 : attenuation;

  // side line to the weight stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_q <= '0;
    end else begin
      side_q[0].token <= entry_token_q;
      side_q[0].red   <= entry_q.result.red;
      side_q[0].green <= entry_q.result.green;
      side_q[0].blue  <= entry_q.result.blue;
      side_q[0].t     <= entry_q.t;
      for (int s = 1; s < SideDepth; s++) begin
        side_q[s] <= side_q[s-1];
      end
    end
  end

  // transmittance loop, select
  always_ff @(posedge clk_i) begin
    l1_trans_q   <= trans_q[side_q[SideAtL0].token.ctx];
    l1_atten_q   <= atten_floored;
    l1_visible_q <= atten_floored != ONE_Q1_23;
  end

  // transmittance loop, partial products
  always_ff @(posedge clk_i) begin
    l2_high_q <= l1_trans_q * l1_atten_q[FIX_W-1:HalfW];
    l2_low_q <= l1_trans_q * l1_atten_q[HalfW-1:0];
    l2_trans_q <= l1_trans_q;
    l2_visible_q <= l1_visible_q;
  end

  // transmittance loop, sum
  assign l2_product = (FullW'(l2_high_q) << HalfW) + FullW'(l2_low_q);

  always_ff @(posedge clk_i) begin
    l3_trans_old_q  <= l2_trans_q;
    l3_trans_next_q <= l2_product[FracBits+:FIX_W];
    l3_sticky_q     <= l2_product[FracBits-1:0] != '0;
    l3_visible_q    <= l2_visible_q;
  end

  // transmittance loop, write back and threshold
  assign l3_ctx = side_q[SideAtL3].token.ctx;
  assign l3_composite = side_q[SideAtL3].token.valid && side_q[SideAtL3].token.sample && !term_q[l3_ctx];
  assign l3_prop = prop_q[l3_ctx];
  assign l3_terminate = l3_composite && !l3_prop && (l3_trans_next_q < cfg_i.t_thresh);
  // with proposals and WMIN above zero the first proposal sample of nonzero alpha is the front,
  // otherwise the first main sample
  assign prop_front = cfg_i.proposal && cfg_i.wmin != '0;
  assign l3_front_pass = l3_prop == prop_front;
  assign l3_front = l3_composite && l3_front_pass && l3_visible_q && !front_found_q[l3_ctx];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_composite_q <= 1'b0;
      w_propose_q   <= 1'b0;
    end else begin
      w_composite_q <= l3_composite && !l3_prop;
      w_propose_q   <= l3_composite && l3_prop;
    end
  end

  always_ff @(posedge clk_i) begin
    w_trans_old_q <= l3_trans_old_q;
    w_trans_new_q <= l3_trans_next_q;
    w_sticky_q    <= l3_sticky_q;
  end

  // weight is the rounded-down share of the removed transmittance
  assign w_side = side_q[SideAtW];
  assign weight = w_trans_old_q - w_trans_new_q - FIX_W'(w_sticky_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m1_token_q      <= '0;
      m1_composite_q  <= 1'b0;
      m1_propose_q    <= 1'b0;
      m2_token_q      <= '0;
      m2_composite_q  <= 1'b0;
      m2_propose_q    <= 1'b0;
      acc_token_q     <= '0;
      acc_composite_q <= 1'b0;
      acc_propose_q   <= 1'b0;
    end else begin
      m1_token_q      <= w_side.token;
      m1_composite_q  <= w_composite_q;
      m1_propose_q    <= w_propose_q;
      m2_token_q      <= m1_token_q;
      m2_composite_q  <= m1_composite_q;
      m2_propose_q    <= m1_propose_q;
      acc_token_q     <= m2_token_q;
      acc_composite_q <= m2_composite_q;
      acc_propose_q   <= m2_propose_q;
    end
  end

  always_ff @(posedge clk_i) begin
    m1_weight_q   <= weight;
    m1_color_q[0] <= color_fix(w_side.red);
    m1_color_q[1] <= color_fix(w_side.green);
    m1_color_q[2] <= color_fix(w_side.blue);
    m1_t_q        <= w_side.t;
  end

  // count code of a proposal weight, then its way to the accumulator stage
  always_ff @(posedge clk_i) begin
    m2_code_q  <= count_code(m1_weight_q, cfg_i.wmin, cfg_i.prop_p);
    acc_code_q <= m2_code_q;
  end

  // color and depth products
  always_ff @(posedge clk_i) begin
    for (int ch = 0; ch < Channels; ch++) begin
      m2_color_high_q[ch] <= m1_weight_q * m1_color_q[ch][FIX_W-1:HalfW];
      m2_color_low_q[ch]  <= m1_weight_q * m1_color_q[ch][HalfW-1:0];
    end
    m2_depth_high_q <= m1_weight_q * m1_t_q[FIX_W-1:HalfW];
    m2_depth_low_q  <= m1_weight_q * m1_t_q[HalfW-1:0];
  end

  always_ff @(posedge clk_i) begin
    for (int ch = 0; ch < Channels; ch++) begin
      acc_color_add_q[ch] <= FIX_W'(((FullW'(m2_color_high_q[ch]) << HalfW)
          + FullW'(m2_color_low_q[ch])) >> FracBits);
    end
    acc_depth_add_q <= FIX_W'(((FullW'(m2_depth_high_q) << HalfW)
        + FullW'(m2_depth_low_q)) >> FracBits);
  end

  // the loop runs on the transmittance of the segment's pass and holds the other one; a
  // proposal segment's codes from its pick index on are its own and start at zero
  always_comb begin
    trans_loaded  = acc_rd_data_i.proposal ? acc_rd_data_i.trans_p : acc_rd_data_i.trans;
    hold_loaded   = acc_rd_data_i.proposal ? acc_rd_data_i.trans : acc_rd_data_i.trans_p;
    counts_loaded = acc_rd_data_i.counts;
    for (int i = 0; i < SegMax; i++) begin
      if (acc_rd_data_i.proposal && 32'(i) >= 32'(start_q[acc_load.ctx])) begin
        counts_loaded[i] = '0;
      end
    end
  end

  // accumulators, loaded at pick and updated per sample
  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NumContexts; c++) begin
      if (acc_load.valid && acc_load.ctx == CtxW'(c)) begin
        trans_q[c]       <= trans_loaded;
        hold_q[c]        <= hold_loaded;
        prop_q[c]        <= acc_rd_data_i.proposal;
        counts_q[c]      <= counts_loaded;
        color_q[c]       <= acc_rd_data_i.color;
        depth_q[c]       <= acc_rd_data_i.depth;
        front_found_q[c] <= acc_rd_data_i.front_found;
        front_q[c]       <= acc_rd_data_i.front;
      end
      if (l3_composite && l3_ctx == CtxW'(c)) begin
        trans_q[c] <= l3_trans_next_q;
      end
      if (l3_front && l3_ctx == CtxW'(c)) begin
        front_found_q[c] <= 1'b1;
        front_q[c]       <= side_q[SideAtL3].t[HINT_T_LSB+:HINT_W];
      end
      if (acc_composite_q && acc_token_q.ctx == CtxW'(c)) begin
        for (int ch = 0; ch < Channels; ch++) begin
          color_q[c][ch] <= color_q[c][ch] + acc_color_add_q[ch];
        end
        depth_q[c] <= depth_q[c] + acc_depth_add_q;
      end
      if (acc_propose_q && acc_token_q.ctx == CtxW'(c)) begin
        counts_q[c][acc_token_q.idx] <= acc_code_q;
      end
    end
  end

  // hand-back with the final accumulators, including a sample in the same stage
  always_comb begin
    for (int ch = 0; ch < Channels; ch++) begin
      color_final[ch] = color_q[acc_token_q.ctx][ch] + (acc_composite_q ? acc_color_add_q[ch] : '0);
    end
    depth_final  = depth_q[acc_token_q.ctx] + (acc_composite_q ? acc_depth_add_q : '0);
    counts_final = counts_q[acc_token_q.ctx];
    if (acc_propose_q) begin
      counts_final[acc_token_q.idx] = acc_code_q;
    end
  end

  // written slot in one-hot groups, zero in a cycle without a hand-back
  logic                                handback_now;
  logic [   SLOT_W-1:0]                handback_slot;
  logic [   SLOT_W-1:0]                handback_index;
  logic [HB_HIGH_N-1:0]                handback_hot_high;
  logic [ HB_LOW_N-1:0]                handback_hot_low;
  logic [NUM_LANES-1:0][WR_HIGH_N-1:0] write_hot_high;
  logic [NUM_LANES-1:0][ WR_LOW_N-1:0] write_hot_low;

  assign handback_now = acc_token_q.valid && acc_token_q.handback;

  always_comb begin
    handback_slot  = slot_q[acc_token_q.ctx];
    handback_index = handback_slot / SLOT_W'(NUM_LANES);
    for (int j = 0; j < HB_HIGH_N; j++) begin
      handback_hot_high[j] = handback_now && 32'(handback_slot) / HB_LOW_N == 32'(j);
    end
    for (int j = 0; j < HB_LOW_N; j++) begin
      handback_hot_low[j] = handback_now && 32'(handback_slot) % HB_LOW_N == 32'(j);
    end
    for (int k = 0; k < NUM_LANES; k++) begin
      for (int j = 0; j < WR_HIGH_N; j++) begin
        write_hot_high[k][j] = handback_now && 32'(handback_slot) % NUM_LANES == 32'(k)
            && 32'(handback_index) / WR_LOW_N == 32'(j);
      end
      for (int j = 0; j < WR_LOW_N; j++) begin
        write_hot_low[k][j] = handback_now && 32'(handback_slot) % NUM_LANES == 32'(k)
            && 32'(handback_index) % WR_LOW_N == 32'(j);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_wr_valid_q    <= 1'b0;
      acc_wr_q          <= '0;
      handback_valid_q  <= 1'b0;
      handback_q        <= '0;
      perf_composited_q <= 1'b0;
    end else begin
      acc_wr_valid_q    <= acc_token_q.valid && acc_token_q.handback;
      handback_valid_q  <= acc_token_q.valid && acc_token_q.handback;
      perf_composited_q <= l3_composite;
      acc_wr_q.hot_high   <= write_hot_high;
      acc_wr_q.hot_low    <= write_hot_low;
      handback_q.hot_high <= handback_hot_high;
      handback_q.hot_low  <= handback_hot_low;
      if (acc_token_q.valid && acc_token_q.handback) begin
        acc_wr_q.slot <= slot_q[acc_token_q.ctx];
        acc_wr_q.terminate <= term_q[acc_token_q.ctx];
        acc_wr_q.acc.proposal <= prop_q[acc_token_q.ctx];
        acc_wr_q.acc.trans       <= prop_q[acc_token_q.ctx] ? hold_q[acc_token_q.ctx] : trans_q[acc_token_q.ctx];
        acc_wr_q.acc.trans_p     <= prop_q[acc_token_q.ctx] ? trans_q[acc_token_q.ctx] : hold_q[acc_token_q.ctx];
        acc_wr_q.acc.counts <= counts_final;
        acc_wr_q.acc.color <= color_final;
        acc_wr_q.acc.depth <= depth_final;
        acc_wr_q.acc.front_found <= front_found_q[acc_token_q.ctx];
        acc_wr_q.acc.front <= front_q[acc_token_q.ctx];
        handback_q.slot <= slot_q[acc_token_q.ctx];
        handback_q.next_idx <= start_q[acc_token_q.ctx] + count_q[acc_token_q.ctx];
        handback_q.composited <= count_q[acc_token_q.ctx];
        handback_q.terminate <= term_q[acc_token_q.ctx];
      end
    end
  end

  assign acc_wr_valid_o    = acc_wr_valid_q;
  assign acc_wr_o          = acc_wr_q;
  assign handback_valid_o  = handback_valid_q;
  assign handback_o        = handback_q;
  assign perf_composited_o = perf_composited_q;

  // invariants
  `FTB_ASSERT(pick_index_range, pick_valid_i |-> 32'(pick_i.idx) <= SegMax)
  `FTB_ASSERT(grant_busy, grant_valid |-> busy_q[grant_ctx])
  `FTB_ASSERT(return_busy, returned.valid |-> busy_q[returned.ctx] && wait_q[returned.ctx])
  `FTB_ASSERT(load_before_samples, acc_load.valid |-> busy_q[acc_load.ctx])
  `FTB_ASSERT(
      load_not_in_use,
      acc_load.valid |-> !(l3_composite && l3_ctx == acc_load.ctx) && !(acc_composite_q && acc_token_q.ctx == acc_load.ctx))
  for (genvar s = SideAtL0 + 1; s <= SideAtL3; s++) begin : g_loop_spacing
    `FTB_ASSERT(loop_spacing,
                side_q[SideAtL0].token.valid && side_q[s].token.valid |-> side_q[SideAtL0].token.ctx != side_q[s].token.ctx)
  end
  `FTB_ASSERT(sample_of_busy, side_q[SideAtL3].token.valid |-> busy_q[l3_ctx])
  `FTB_ASSERT(handback_of_busy,
              acc_token_q.valid && acc_token_q.handback |-> busy_q[acc_token_q.ctx])
  `FTB_ASSERT(read_index_range, rb_rd_valid_o |-> 32'(rb_rd_tag_o.idx) < SegMax)
  `FTB_ASSERT(handback_index_range, handback_valid_o |-> 32'(handback_o.next_idx) <= SegMax)
  `FTB_ASSERT(handback_with_write, handback_valid_o == acc_wr_valid_o)
  `FTB_ASSERT(trans_bound, acc_wr_valid_o |-> acc_wr_o.acc.trans <= ONE_Q1_23)
  `FTB_ASSERT(trans_p_bound, acc_wr_valid_o |-> acc_wr_o.acc.trans_p <= ONE_Q1_23)
  `FTB_ASSERT(no_proposal_terminate, l3_terminate |-> !l3_prop)
  `FTB_ASSERT(terminate_after_sample,
              handback_valid_o && handback_o.terminate |-> handback_o.composited != '0)
  `FTB_ASSERT(terminate_with_write, handback_valid_o |-> handback_o.terminate == acc_wr_o.terminate)
  `FTB_ASSERT(
      handback_high_group,
      handback_o.hot_high == (HB_HIGH_N'(handback_valid_o) << 32'(handback_o.slot) / HB_LOW_N))
  `FTB_ASSERT(
      handback_low_group,
      handback_o.hot_low == (HB_LOW_N'(handback_valid_o) << 32'(handback_o.slot) % HB_LOW_N))
  for (genvar k = 0; k < NUM_LANES; k++) begin : g_write_groups
    `FTB_ASSERT(write_high_group,
                acc_wr_o.hot_high[k] == (WR_HIGH_N'(acc_wr_valid_o && 32'(acc_wr_o.slot) % NUM_LANES == k)
                << 32'(acc_wr_o.slot) / NUM_LANES / WR_LOW_N))
    `FTB_ASSERT(write_low_group,
                acc_wr_o.hot_low[k] == (WR_LOW_N'(acc_wr_valid_o && 32'(acc_wr_o.slot) % NUM_LANES == k)
                << 32'(acc_wr_o.slot) / NUM_LANES % WR_LOW_N))
  end
  `FTB_ASSERT(terminate_below_thresh,
              acc_wr_valid_o && acc_wr_o.terminate |-> acc_wr_o.acc.trans < cfg_i.t_thresh)
  `FTB_ASSERT(floor_transparent, floor_a_q |=> l1_atten_q == ONE_Q1_23 && !l1_visible_q)
  // over registers only, since Verilator judged the same check through a net of the load wrongly
  for (genvar c = 0; c < NumContexts; c++) begin : g_front_checks
    // verilog_format: off
    `FTB_ASSERT(front_once, front_found_q[c] && !(acc_line_q[ACC_READ_LATENCY-1].valid
                && acc_line_q[ACC_READ_LATENCY-1].ctx == CtxW'(c))
                |=> front_found_q[c] && $stable(front_q[c]))
    // verilog_format: on
  end

`ifndef FTB_NO_ASSERT
  // each sample's token, t, floor and attenuation carried beside the datapath to the loop's last
  // stage, counted from the datapath registers rather than from the side line. After the entry
  // register x_q is four cycles on, the attenuation six and the last loop stage nine.
  localparam int unsigned TrackDepth = 9;
  localparam int unsigned FloorDepth = 5;
  localparam int unsigned AttenDepth = 3;

  token_t [TrackDepth-1:0] track_token_q;
  logic [TrackDepth-1:0][FIX_W-1:0] track_t_q;
  logic [FloorDepth-1:0] track_floor_q;
  logic [AttenDepth-1:0][FIX_W-1:0] track_atten_q;
  logic track_sample;
  logic [CtxW-1:0] track_ctx;
  logic track_visible;
  logic track_front;
  logic front_due_q;
  logic [CtxW-1:0] front_due_ctx_q;
  logic [HINT_W-1:0] front_due_t_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_token_q <= '0;
      front_due_q   <= 1'b0;
    end else begin
      track_token_q <= {track_token_q[TrackDepth-2:0], entry_token_q};
      front_due_q   <= track_front;
    end
  end

  always_ff @(posedge clk_i) begin
    track_t_q       <= {track_t_q[TrackDepth-2:0], entry_q.t};
    track_floor_q   <= {track_floor_q[FloorDepth-2:0], x_q < cfg_i.alpha_floor};
    track_atten_q   <= {track_atten_q[AttenDepth-2:0], attenuation};
    front_due_ctx_q <= track_ctx;
    front_due_t_q   <= track_t_q[TrackDepth-1][HINT_T_LSB+:HINT_W];
  end

  assign track_sample = track_token_q[TrackDepth-1].valid && track_token_q[TrackDepth-1].sample;
  assign track_ctx = track_token_q[TrackDepth-1].ctx;
  assign track_visible = !track_floor_q[FloorDepth-1] && track_atten_q[AttenDepth-1] != ONE_Q1_23;
  assign track_front = track_sample && !term_q[track_ctx] && track_visible && !front_found_q[track_ctx]
      && (prop_q[track_ctx] == prop_front);

  `FTB_ASSERT(front_of_visible, l3_front |-> track_visible)
  `FTB_ASSERT(
      front_of_sample,
      front_due_q |-> front_found_q[front_due_ctx_q] && front_q[front_due_ctx_q] == front_due_t_q)
  for (genvar c = 0; c < NumContexts; c++) begin : g_front_rise
    // verilog_format: off
    `FTB_ASSERT(front_found_by_sample, !front_found_q[c] && !(acc_line_q[ACC_READ_LATENCY-1].valid
                && acc_line_q[ACC_READ_LATENCY-1].ctx == CtxW'(c))
                && !(track_front && track_ctx == CtxW'(c)) |=> !front_found_q[c])
    // verilog_format: on
  end

  // the record as loaded, against which each pass's hand-back is checked
  logic [NumContexts-1:0][FIX_W-1:0] check_trans_q;
  logic [NumContexts-1:0][FIX_W-1:0] check_trans_p_q;
  logic [NumContexts-1:0][Channels-1:0][FIX_W-1:0] check_color_q;
  logic [NumContexts-1:0][FIX_W-1:0] check_depth_q;
  logic [NumContexts-1:0] check_found_q;
  logic [NumContexts-1:0][HINT_W-1:0] check_front_q;
  prop_counts_t [NumContexts-1:0] check_counts_q;
  logic [CtxW-1:0] handback_ctx;
  logic proposal_kept;
  logic main_kept;

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NumContexts; c++) begin
      if (acc_load.valid && acc_load.ctx == CtxW'(c)) begin
        check_trans_q[c]   <= acc_rd_data_i.trans;
        check_trans_p_q[c] <= acc_rd_data_i.trans_p;
        check_color_q[c]   <= acc_rd_data_i.color;
        check_depth_q[c]   <= acc_rd_data_i.depth;
        check_found_q[c]   <= acc_rd_data_i.front_found;
        check_front_q[c]   <= acc_rd_data_i.front;
        check_counts_q[c]  <= acc_rd_data_i.counts;
      end
    end
  end

  assign handback_ctx = acc_token_q.ctx;
  assign proposal_kept = hold_q[handback_ctx] == check_trans_q[handback_ctx]
      && color_final == check_color_q[handback_ctx] && depth_final == check_depth_q[handback_ctx]
      && !term_q[handback_ctx] && (prop_front || (front_found_q[handback_ctx] == check_found_q[handback_ctx]
      && front_q[handback_ctx] == check_front_q[handback_ctx]));
  assign main_kept = hold_q[handback_ctx] == check_trans_p_q[handback_ctx]
      && counts_final == check_counts_q[handback_ctx];

  `FTB_ASSERT(proposal_keeps_main, handback_now && prop_q[handback_ctx] |-> proposal_kept)
  `FTB_ASSERT(main_keeps_proposal, handback_now && !prop_q[handback_ctx] |-> main_kept)
  `FTB_ASSERT(
      head_of_pass,
      entry_token_q.valid && entry_token_q.sample |-> entry_q.head == prop_q[entry_token_q.ctx])
`endif

  `FTB_ASSERT_KNOWN(rb_rd_valid_known, rb_rd_valid_o)
  `FTB_ASSERT_KNOWN(acc_rd_valid_known, acc_rd_valid_o)
  `FTB_ASSERT_KNOWN(handback_valid_known, handback_valid_o)
  `FTB_ASSERT_KNOWN(pick_ready_known, pick_ready_o)
  `FTB_COVER(all_contexts_busy, &busy_q)
  `FTB_COVER(read_every_cycle, rb_rd_valid_o && $past(rb_rd_valid_o) && $past(rb_rd_valid_o, 2))

endmodule
