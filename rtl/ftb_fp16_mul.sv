module ftb_fp16_mul
  import ftb_pkg::*;
#(
    // the exact product is scaled by 2^ExpOffset before it is rounded and range checked
    parameter int ExpOffset = 0
) (
    input  logic              clk_i,
    input  logic [       1:0] en_i,
    input  logic [FP16_W-1:0] a_i,
    input  logic [FP16_W-1:0] b_i,
    output logic [FP16_W-1:0] y_o
);

  localparam int unsigned ExpW = 5;
  localparam int unsigned ManW = 10;
  localparam int unsigned SigW = ManW + 1;
  localparam int unsigned ProdW = 2 * SigW;
  localparam int unsigned PieceW = 4;
  localparam int unsigned Pieces = 3;
  localparam int unsigned PartialW = SigW + PieceW;
  localparam int unsigned SumW = ExpW + 2;
  localparam logic [ExpW-1:0] ExpMax = '1;
  localparam logic signed [SumW-1:0] Bias = SumW'(15 - ExpOffset);
  localparam logic [FP16_W-1:0] QuietNan = 16'h7E00;

  // a product of normal operands has a biased exponent from -13 to 48 before the offset
  if (ExpOffset < -51 || ExpOffset > 15) begin : g_offset_check
    $fatal(1, "ExpOffset must keep the exponent within SumW bits");
  end

  typedef enum logic [1:0] {
    ClassNormal,
    ClassNan,
    ClassInf,
    ClassZero
  } class_e;

  logic sign;
  logic [ExpW-1:0] a_exp;
  logic [ExpW-1:0] b_exp;
  logic a_zero;
  logic b_zero;
  logic a_inf;
  logic b_inf;
  logic a_nan;
  logic b_nan;

  assign sign   = a_i[15] ^ b_i[15];
  assign a_exp  = a_i[14:10];
  assign b_exp  = b_i[14:10];
  assign a_zero = a_exp == '0;
  assign b_zero = b_exp == '0;
  assign a_inf  = (a_exp == ExpMax) && (a_i[ManW-1:0] == '0);
  assign b_inf  = (b_exp == ExpMax) && (b_i[ManW-1:0] == '0);
  assign a_nan  = (a_exp == ExpMax) && (a_i[ManW-1:0] != '0);
  assign b_nan  = (b_exp == ExpMax) && (b_i[ManW-1:0] != '0);

  // specials, then the significand product in [2^20, 2^22) as three partial products, so that
  // the wide fan-out of each operand bit meets only a short carry chain before the register
  class_e operand_class;

  always_comb begin
    if (a_nan || b_nan || (a_inf && b_zero) || (a_zero && b_inf)) begin
      operand_class = ClassNan;
    end else if (a_inf || b_inf) begin
      operand_class = ClassInf;
    end else if (a_zero || b_zero) begin
      operand_class = ClassZero;
    end else begin
      operand_class = ClassNormal;
    end
  end

  logic [SigW-1:0] a_sig;
  logic [PieceW*Pieces-1:0] b_sig;
  logic [Pieces-1:0][PartialW-1:0] partial_q;
  logic signed [SumW-1:0] exp_base_q;
  logic sign_q;
  class_e class_q;

  assign a_sig = {1'b1, a_i[ManW-1:0]};
  assign b_sig = (PieceW * Pieces)'({1'b1, b_i[ManW-1:0]});

  always_ff @(posedge clk_i) begin
    if (en_i[0]) begin
      for (int piece = 0; piece < Pieces; piece++) begin
        partial_q[piece] <= PartialW'(a_sig) * PartialW'(b_sig[PieceW*piece+:PieceW]);
      end
      exp_base_q <= $signed({2'b00, a_exp}) + $signed({2'b00, b_exp}) - Bias;
      sign_q     <= sign;
      class_q    <= operand_class;
    end
  end

  // significand product
  logic [ProdW-1:0] product_q;
  logic signed [SumW-1:0] exp_base_product_q;
  logic sign_product_q;
  class_e class_product_q;

  always_ff @(posedge clk_i) begin
    if (en_i[1]) begin
      product_q <= (ProdW'(partial_q[2]) << (2 * PieceW)) + (ProdW'(partial_q[1]) << PieceW)
          + ProdW'(partial_q[0]);
      exp_base_product_q <= exp_base_q;
      sign_product_q <= sign_q;
      class_product_q <= class_q;
    end
  end

  // round to nearest even
  logic high;
  logic [SigW-1:0] keep;
  logic guard;
  logic sticky;
  logic round_up;
  logic [SigW:0] rounded;

  assign high = product_q[ProdW-1];

  always_comb begin
    if (high) begin
      keep   = product_q[ProdW-1-:SigW];
      guard  = product_q[ProdW-1-SigW];
      sticky = |product_q[ProdW-2-SigW:0];
    end else begin
      keep   = product_q[ProdW-2-:SigW];
      guard  = product_q[ProdW-2-SigW];
      sticky = |product_q[ProdW-3-SigW:0];
    end
  end

  assign round_up = guard && (sticky || keep[0]);
  assign rounded  = {1'b0, keep} + (SigW + 1)'(round_up);

  // the exponent and its range checks are formed for each carry beside the rounding, so only a
  // select waits for it
  logic [3:0][SumW-1:0] exp_choice;
  logic [3:0] under_choice;
  logic [3:0] over_choice;
  logic [1:0] carry;
  logic [ExpW-1:0] exp_sum;
  logic under;
  logic over;

  always_comb begin
    for (int step = 0; step < 4; step++) begin
      exp_choice[step]   = exp_base_product_q + SumW'(step);
      under_choice[step] = $signed(exp_choice[step]) <= 0;
      over_choice[step]  = $signed(exp_choice[step]) >= $signed(SumW'(ExpMax));
    end
  end

  assign carry   = 2'(high) + 2'(rounded[SigW]);
  assign exp_sum = exp_choice[carry][ExpW-1:0];
  assign under   = under_choice[carry];
  assign over    = over_choice[carry];

  // specials, then flush and overflow
  always_comb begin
    unique case (class_product_q)
      ClassNan:  y_o = QuietNan;
      ClassInf:  y_o = {sign_product_q, ExpMax, ManW'(0)};
      ClassZero: y_o = {sign_product_q, 15'd0};
      default: begin
        if (under) begin
          y_o = {sign_product_q, 15'd0};
        end else if (over) begin
          y_o = {sign_product_q, ExpMax, ManW'(0)};
        end else begin
          y_o = {sign_product_q, exp_sum, rounded[ManW-1:0]};
        end
      end
    endcase
  end

  // checks of a result against the inputs it was taken from, two edges before with en_i[0] and
  // then en_i[1] (FP16 arithmetic in the specification). A result is never a subnormal, it is NaN
  // (0x7E00) exactly for a NaN input or infinity times zero, and infinity or zero with the XOR of
  // the signs for another infinite or zero input. Otherwise it has the sign of the exact product
  // and a magnitude that is zero only below 2^-14, infinite only from 65520 (where rounding
  // reaches 2^16) and else within half a unit in the last place of the exact product, and even
  // at exactly half. Values are held in units of 2^-80.
  `include "ftb_assert.svh"
`ifndef FTB_NO_ASSERT
  localparam logic signed [127:0] Unbounded = 128'sd1 <<< 126;

  logic                in_known;
  logic                in_invalid;
  logic                in_special;
  logic        [ 15:0] in_special_result;
  logic                in_sign;
  logic signed [127:0] in_value;
  logic                out_nan;
  logic signed [127:0] out_value;
  logic signed [127:0] out_half_ulp;
  logic signed [127:0] out_low;
  logic signed [127:0] out_high;
  logic signed [127:0] out_min;
  logic signed [127:0] out_max;

  assign in_known = !$isunknown({a_i, b_i});
  assign in_invalid = ((a_i[14:10] == 5'h1F) && (a_i[9:0] != '0))
      || ((b_i[14:10] == 5'h1F) && (b_i[9:0] != '0))
      || ((a_i[14:0] == 15'h7C00) && (b_i[14:10] == '0))
      || ((a_i[14:10] == '0) && (b_i[14:0] == 15'h7C00));
  assign in_sign = a_i[15] ^ b_i[15];
  assign in_special = (a_i[14:10] == 5'h1F) || (b_i[14:10] == 5'h1F) || (a_i[14:10] == '0)
      || (b_i[14:10] == '0);
  assign in_special_result = {
    in_sign, ((a_i[14:10] == 5'h1F) || (b_i[14:10] == 5'h1F)) ? 15'h7C00 : 15'h0000
  };
  assign in_value = ((128'({1'b1, a_i[9:0]}) * 128'({1'b1, b_i[9:0]}))
      << (a_i[14:10] + b_i[14:10] + 30)) * (in_sign ? -1 : 1);

  // the exact values that round to the result, [out_min, out_max] in magnitude, in units of the
  // product before its 2^ExpOffset
  localparam int unsigned OutShift = 55 - ExpOffset;

  assign out_nan = (y_o[14:10] == 5'h1F) && (y_o[9:0] != '0);
  assign out_value = 128'({1'b1, y_o[9:0]}) << (32'(y_o[14:10]) + OutShift);
  assign out_half_ulp = 128'd1 << (32'(y_o[14:10]) + OutShift - 1);
  assign out_low = (y_o[14:0] == '0) ? 128'sd0 :
      (y_o[14:0] == 15'h7C00) ? (128'shFFF0 <<< (OutShift + 25)) :
      out_value - out_half_ulp + 128'(y_o[0]);
  assign out_high = (y_o[14:0] == '0) ? (128'sd1 <<< (OutShift + 11)) - 1 :
      (y_o[14:0] == 15'h7C00) ? Unbounded : out_value + out_half_ulp - 128'(y_o[0]);
  assign out_min = y_o[15] ? -out_high : out_low;
  assign out_max = y_o[15] ? -((out_low == 0) ? 128'sd1 : out_low) : out_high;

  // a result loaded from stage one into stage two, present one edge after
  sequence loaded; en_i[0] ##1 en_i[1]; endsequence
`endif
  `FTB_ASSERT_NORST(not_subnormal, loaded |=> (y_o[14:10] != '0) || (y_o[9:0] == '0))
  `FTB_ASSERT_NORST(nan_only_invalid, loaded ##1 out_nan |-> $past(in_invalid, 2))
  `FTB_ASSERT_NORST(invalid_nan, loaded ##1 $past(in_invalid, 2) |-> (y_o == 16'h7E00))
  `FTB_ASSERT_NORST(special_of_inputs, loaded ##1 $past(in_special && !in_invalid, 2)
                                       |-> (y_o == $past(in_special_result, 2)))
  `FTB_ASSERT_NORST(value_of_product, loaded ##1 $past(!in_special, 2) |-> $past(in_value, 2)
                                      inside {[out_min : out_max]})
  `FTB_ASSERT_NORST(output_known, loaded ##1 $past(in_known, 2) |-> !$isunknown(y_o))

endmodule
