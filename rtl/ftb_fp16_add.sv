module ftb_fp16_add
  import ftb_pkg::*;
(
    input  logic              clk_i,
    input  logic [       1:0] en_i,
    input  logic [FP16_W-1:0] a_i,
    input  logic [FP16_W-1:0] b_i,
    output logic [FP16_W-1:0] y_o
);

  localparam int unsigned ExpW = 5;
  localparam int unsigned ManW = 10;
  localparam int unsigned SigW = ManW + 1;
  localparam int unsigned ExtraW = 3;
  localparam int unsigned ExtW = SigW + ExtraW;
  localparam int unsigned LzW = $clog2(ExtW);
  localparam int unsigned ExpSW = ExpW + 2;
  localparam logic [ExpW-1:0] ExpMax = '1;
  localparam logic [FP16_W-1:0] QuietNan = 16'h7E00;

  logic [ExpW-1:0] a_exp;
  logic [ExpW-1:0] b_exp;
  logic a_zero;
  logic b_zero;
  logic a_inf;
  logic b_inf;
  logic a_nan;
  logic b_nan;

  assign a_exp  = a_i[14:10];
  assign b_exp  = b_i[14:10];
  assign a_zero = a_exp == '0;
  assign b_zero = b_exp == '0;
  assign a_inf  = (a_exp == ExpMax) && (a_i[ManW-1:0] == '0);
  assign b_inf  = (b_exp == ExpMax) && (b_i[ManW-1:0] == '0);
  assign a_nan  = (a_exp == ExpMax) && (a_i[ManW-1:0] != '0);
  assign b_nan  = (b_exp == ExpMax) && (b_i[ManW-1:0] != '0);

  // both orders are aligned beside the magnitude compare, so only a select follows it
  logic swap;
  logic subtract;
  logic [ExpW:0] greater;

  assign swap = b_i[14:0] > a_i[14:0];
  assign subtract = a_i[15] ^ b_i[15];
  assign greater = swap ? b_i[15:10] : a_i[15:10];

  // align with guard, round and sticky bits; the order not taken may wrap and is dropped
  function automatic logic [ExtW-1:0] align(logic [ManW-1:0] mantissa, logic [ExpW-1:0] distance);
    logic [LzW-1:0] shift;
    logic [2*ExtW-1:0] wide;
    shift = (distance > ExpW'(ExtW)) ? LzW'(ExtW) : LzW'(distance);
    wide  = {1'b1, mantissa, ExtraW'(0), ExtW'(0)} >> shift;
    return {wide[2*ExtW-1:ExtW+1], wide[ExtW] | (|wide[ExtW-1:0])};
  endfunction

  logic [ExtW-1:0] a_ext;
  logic [ExtW-1:0] b_ext;
  logic [ExtW-1:0] a_aligned;
  logic [ExtW-1:0] b_aligned;

  assign a_ext = {1'b1, a_i[ManW-1:0], ExtraW'(0)};
  assign b_ext = {1'b1, b_i[ManW-1:0], ExtraW'(0)};
  assign b_aligned = align(b_i[ManW-1:0], a_exp - b_exp);
  assign a_aligned = align(a_i[ManW-1:0], b_exp - a_exp);

  // specials are settled in the first stage and carried beside the sum
  logic special;
  logic [FP16_W-1:0] special_value;

  always_comb begin
    special = 1'b1;
    if (a_nan || b_nan || (a_inf && b_inf && subtract)) begin
      special_value = QuietNan;
    end else if (a_inf) begin
      special_value = a_i;
    end else if (b_inf) begin
      special_value = b_i;
    end else if (a_zero && b_zero) begin
      special_value = {a_i[15] & b_i[15], 15'd0};
    end else if (a_zero) begin
      special_value = b_i;
    end else if (b_zero) begin
      special_value = a_i;
    end else begin
      special = 1'b0;
      special_value = '0;
    end
  end

  // aligned operands, the larger magnitude first
  logic [ExtW-1:0] larger_q;
  logic [ExtW-1:0] smaller_q;
  logic subtract_q;
  logic [ExpW:0] greater_align_q;
  logic special_align_q;
  logic [FP16_W-1:0] special_value_align_q;

  always_ff @(posedge clk_i) begin
    if (en_i[0]) begin
      larger_q <= swap ? b_ext : a_ext;
      smaller_q <= swap ? a_aligned : b_aligned;
      subtract_q <= subtract;
      greater_align_q <= greater;
      special_align_q <= special;
      special_value_align_q <= special_value;
    end
  end

  // sum, never negative since the larger magnitude comes first
  logic [ExtW:0] sum_q;
  logic [ExpW:0] greater_q;
  logic special_q;
  logic [FP16_W-1:0] special_value_q;

  always_ff @(posedge clk_i) begin
    if (en_i[1]) begin
      sum_q <= subtract_q ? {1'b0, larger_q} - {1'b0, smaller_q}
          : {1'b0, larger_q} + {1'b0, smaller_q};
      greater_q <= greater_align_q;
      special_q <= special_align_q;
      special_value_q <= special_value_align_q;
    end
  end

  // normalize
  logic [LzW-1:0] lead_zeros;
  logic [ExtW-1:0] shifted;
  logic [SigW-1:0] keep;
  logic guard;
  logic sticky;
  logic signed [ExpSW-1:0] exp_norm;

  always_comb begin
    lead_zeros = '0;
    for (int unsigned bit_index = 0; bit_index < ExtW; bit_index++) begin
      if (sum_q[bit_index]) begin
        lead_zeros = LzW'(ExtW - 1 - bit_index);
      end
    end
  end

  assign shifted = sum_q[ExtW-1:0] << lead_zeros;

  always_comb begin
    if (sum_q[ExtW]) begin
      keep     = sum_q[ExtW-:SigW];
      guard    = sum_q[ExtraW];
      sticky   = |sum_q[ExtraW-1:0];
      exp_norm = $signed({2'b00, greater_q[ExpW-1:0]}) + ExpSW'(1);
    end else begin
      keep     = shifted[ExtW-1-:SigW];
      guard    = shifted[ExtraW-1];
      sticky   = |shifted[ExtraW-2:0];
      exp_norm = $signed({2'b00, greater_q[ExpW-1:0]}) - $signed({2'b00, lead_zeros});
    end
  end

  // round to nearest even
  logic round_up;
  logic [SigW:0] rounded;
  logic signed [ExpSW-1:0] exp_final;

  assign round_up  = guard && (sticky || keep[0]);
  assign rounded   = {1'b0, keep} + (SigW + 1)'(round_up);
  assign exp_final = exp_norm + $signed(ExpSW'(rounded[SigW]));

  always_comb begin
    if (special_q) begin
      y_o = special_value_q;
    end else if (sum_q == '0) begin
      y_o = '0;
    end else if (exp_final <= 0) begin
      y_o = {greater_q[ExpW], 15'd0};
    end else if (exp_final >= $signed(ExpSW'(ExpMax))) begin
      y_o = {greater_q[ExpW], ExpMax, ManW'(0)};
    end else begin
      y_o = {greater_q[ExpW], exp_final[ExpW-1:0], rounded[ManW-1:0]};
    end
  end

  // checks of a result against the inputs it was taken from, two edges before with en_i[0] and
  // then en_i[1] (FP16 arithmetic in the specification). A result is never a subnormal, it is NaN
  // (0x7E00) exactly for a NaN input or infinities of opposite signs, an infinite input's
  // infinity for another infinite input, and for two zero inputs a zero that is -0 only when both
  // are. Otherwise, from the inputs that are not zero, it is +0 for an exact sum of zero, and else
  // has the sign of the exact sum and a magnitude that is zero only below 2^-14, infinite only
  // from 65520 (where rounding reaches 2^16) and else within half a unit in the last place of the
  // exact sum, and even at exactly half. Values are held in units of 2^-80.
  `include "ftb_assert.svh"
`ifndef FTB_NO_ASSERT
  localparam logic signed [127:0] Unbounded = 128'sd1 <<< 126;

  logic                in_known;
  logic                in_invalid;
  logic                in_special;
  logic        [ 15:0] in_special_result;
  logic signed [127:0] in_a;
  logic signed [127:0] in_b;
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
      || ((a_i[14:0] == 15'h7C00) && (b_i[14:0] == 15'h7C00) && (a_i[15] != b_i[15]));
  assign in_special = (a_i[14:10] == 5'h1F) || (b_i[14:10] == 5'h1F)
      || ((a_i[14:10] == '0) && (b_i[14:10] == '0));
  assign in_special_result = (a_i[14:10] == 5'h1F) ? a_i : (b_i[14:10] == 5'h1F) ? b_i :
      {a_i[15] & b_i[15], 15'h0000};
  assign in_a = (a_i[14:10] == '0) ? 128'sd0 :
      (128'({1'b1, a_i[9:0]}) << (a_i[14:10] + 55)) * (a_i[15] ? -1 : 1);
  assign in_b = (b_i[14:10] == '0) ? 128'sd0 :
      (128'({1'b1, b_i[9:0]}) << (b_i[14:10] + 55)) * (b_i[15] ? -1 : 1);
  assign in_value = in_a + in_b;

  // the exact values that round to the result, [out_min, out_max] in magnitude
  assign out_nan = (y_o[14:10] == 5'h1F) && (y_o[9:0] != '0);
  assign out_value = 128'({1'b1, y_o[9:0]}) << (y_o[14:10] + 55);
  assign out_half_ulp = 128'd1 << (y_o[14:10] + 54);
  assign out_low = (y_o[14:0] == '0) ? 128'sd0 : (y_o[14:0] == 15'h7C00) ? (128'shFFF0 <<< 80) :
      out_value - out_half_ulp + 128'(y_o[0]);
  assign out_high = (y_o[14:0] == '0) ? (128'sd1 <<< 66) - 1 : (y_o[14:0] == 15'h7C00) ? Unbounded :
      out_value + out_half_ulp - 128'(y_o[0]);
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
  `FTB_ASSERT_NORST(value_of_sum, loaded ##1 $past(!in_special, 2) |-> $past(in_value, 2)
                                  inside {[out_min : out_max]})
  `FTB_ASSERT_NORST(output_known, loaded ##1 $past(in_known, 2) |-> !$isunknown(y_o))

endmodule
