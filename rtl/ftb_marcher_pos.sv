`include "ftb_assert.svh"

module ftb_marcher_pos
  import ftb_pkg::*;
#(
    parameter  int unsigned TagW    = 1,
    localparam int unsigned Latency = 5
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         in_valid_i,
    input  logic [SLOT_W-1:0]            in_slot_i,
    input  logic [  TagW-1:0]            in_tag_i,
    input  logic [ FIX_W-1:0]            in_t_i,
    input  logic [       2:0][FIX_W-1:0] in_org_i,
    input  logic [       2:0][FIX_W-1:0] in_dir_i,
    output logic                         out_valid_o,
    output logic [SLOT_W-1:0]            out_slot_o,
    output logic [  TagW-1:0]            out_tag_o,
    output logic [ FIX_W-1:0]            out_t_o,
    output logic [       2:0][FIX_W-1:0] out_pos_o
);

  // t times d is split into two halves of t and four pieces of d, so that each partial
  // product is short
  localparam int unsigned SplitW = 6;
  localparam int unsigned Pieces = 4;
  localparam int unsigned PaddedW = SplitW * Pieces;
  localparam int unsigned TLowW = 13;
  localparam int unsigned RowW = TLowW + FIX_W + 1;
  localparam int unsigned ProdW = 2 * FIX_W;
  localparam int unsigned ProdShift = 17;
  localparam int unsigned OrgShift = 5;
  localparam int unsigned SumW = 32;
  localparam logic [SumW-1:0] PosMax = SumW'((1 << FIX_W) - 1);

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [TagW-1:0]   tag;
    logic [FIX_W-1:0]  t;
  } stage_tag_t;

  logic [Latency-1:0] valid_q;
  stage_tag_t [Latency-1:0] tag_q;

  // operand stage
  logic [2:0][FIX_W-1:0] op_org_q;
  logic [2:0][FIX_W-1:0] op_dir_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], in_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    tag_q[0] <= '{slot: in_slot_i, tag: in_tag_i, t: in_t_i};
    for (int unsigned s = 1; s < Latency; s++) begin
      tag_q[s] <= tag_q[s-1];
    end
  end

  always_ff @(posedge clk_i) begin
    op_org_q <= in_org_i;
    op_dir_q <= in_dir_i;
  end

  for (genvar axis = 0; axis < 3; axis++) begin : g_axis
    logic [1:0][TLowW-1:0] t_half;
    logic [PaddedW-1:0] dir_magnitude;
    logic [1:0][Pieces-1:0][TLowW+SplitW-1:0] part_q;
    logic [1:0][TLowW-1:0] part_t_q;
    logic part_negative_q;
    logic signed [FIX_W-1:0] part_org_q;
    logic [1:0][RowW-1:0] row_q;
    logic signed [FIX_W-1:0] row_org_q;
    logic signed [ProdW-1:0] prod_q;
    logic signed [FIX_W-1:0] prod_org_q;
    logic signed [SumW-1:0] org_scaled;
    logic signed [SumW-1:0] prod_scaled;
    logic signed [SumW-1:0] sum_q;

    // partial products of the magnitude bits of d, all unsigned; the sign bit of d is taken
    // back as a subtraction in the row, which keeps it off the multipliers
    assign t_half[0] = tag_q[0].t[TLowW-1:0];
    assign t_half[1] = TLowW'(tag_q[0].t[FIX_W-1:TLowW]);

    assign dir_magnitude = PaddedW'(op_dir_q[axis][FIX_W-2:0]);

    always_ff @(posedge clk_i) begin
      part_org_q      <= $signed(op_org_q[axis]);
      part_negative_q <= op_dir_q[axis][FIX_W-1];
      for (int half = 0; half < 2; half++) begin
        part_t_q[half] <= t_half[half];
        for (int piece = 0; piece < Pieces; piece++) begin
          part_q[half][piece] <= (TLowW + SplitW)'(t_half[half])
              * (TLowW + SplitW)'(dir_magnitude[SplitW*piece+:SplitW]);
        end
      end
    end

    // one row per half of t, taken modulo 2^RowW
    always_ff @(posedge clk_i) begin
      row_org_q <= part_org_q;
      for (int half = 0; half < 2; half++) begin
        row_q[half] <= (RowW'(part_q[half][3]) << (3 * SplitW))
            + (RowW'(part_q[half][2]) << (2 * SplitW)) + (RowW'(part_q[half][1]) << SplitW)
            + RowW'(part_q[half][0])
            - (part_negative_q ? (RowW'(part_t_q[half]) << (FIX_W - 1)) : '0);
      end
    end

    // full product
    always_ff @(posedge clk_i) begin
      prod_org_q <= row_org_q;
      prod_q     <= (ProdW'($signed(row_q[1])) <<< TLowW) + ProdW'($signed(row_q[0]));
    end

    // origin add
    assign org_scaled  = SumW'(prod_org_q) <<< OrgShift;
    assign prod_scaled = SumW'(prod_q >>> ProdShift);

    always_ff @(posedge clk_i) begin
      sum_q <= org_scaled + prod_scaled;
    end

    // clamp into the box
    always_comb begin
      if (sum_q < 0) begin
        out_pos_o[axis] = '0;
      end else if (sum_q > $signed(PosMax)) begin
        out_pos_o[axis] = PosMax[FIX_W-1:0];
      end else begin
        out_pos_o[axis] = sum_q[FIX_W-1:0];
      end
    end
  end

  assign out_valid_o = valid_q[Latency-1];
  assign out_slot_o  = tag_q[Latency-1].slot;
  assign out_tag_o   = tag_q[Latency-1].tag;
  assign out_t_o     = tag_q[Latency-1].t;

  `FTB_ASSERT_KNOWN(out_valid_known, out_valid_o)
  `FTB_ASSERT(out_known, out_valid_o |-> !$isunknown({out_slot_o, out_tag_o, out_t_o, out_pos_o}))

endmodule
