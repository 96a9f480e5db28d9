module ftb_fp16_from_fixed
  import ftb_pkg::*;
#(
    parameter int unsigned InWidth = 24,
    parameter int unsigned Frac    = 23
) (
    input  logic [InWidth-1:0] x_i,
    output logic [ FP16_W-1:0] y_o
);

  localparam int unsigned ExpW = 5;
  localparam int unsigned ManW = 10;
  localparam int unsigned SigW = ManW + 1;
  localparam int unsigned ExtraW = 2;
  localparam int unsigned NormW = InWidth + SigW + ExtraW;
  localparam int unsigned LzW = $clog2(InWidth + 1);
  localparam int unsigned ExpSW = 16;
  localparam logic [ExpW-1:0] ExpMax = '1;
  localparam int ExpTop = int'(InWidth) - 1 - int'(Frac) + 15;

  // leading one
  logic [LzW-1:0] lead_zeros;

  always_comb begin
    lead_zeros = '0;
    for (int unsigned bit_index = 0; bit_index < InWidth; bit_index++) begin
      if (x_i[bit_index]) begin
        lead_zeros = LzW'(InWidth - 1 - bit_index);
      end
    end
  end

  logic [NormW-1:0] shifted;
  logic [SigW-1:0] keep;
  logic guard;
  logic sticky;

  assign shifted = {x_i, (SigW + ExtraW)'(0)} << lead_zeros;
  assign keep = shifted[NormW-1-:SigW];
  assign guard = shifted[NormW-1-SigW];
  assign sticky = |shifted[NormW-2-SigW:0];

  // round to nearest even
  logic round_up;
  logic [SigW:0] rounded;
  logic signed [ExpSW-1:0] exp_final;

  assign round_up = guard && (sticky || keep[0]);
  assign rounded = {1'b0, keep} + (SigW + 1)'(round_up);
  assign exp_final = ExpSW'(ExpTop) - $signed(
      {(ExpSW - LzW)'(0), lead_zeros}
  ) + $signed(
      ExpSW'(rounded[SigW])
  );

  always_comb begin
    if (x_i == '0 || exp_final <= 0) begin
      y_o = '0;
    end else if (exp_final >= $signed(ExpSW'(ExpMax))) begin
      y_o = {1'b0, ExpMax, ManW'(0)};
    end else begin
      y_o = {1'b0, exp_final[ExpW-1:0], rounded[ManW-1:0]};
    end
  end

  // checks (FP16 arithmetic in the specification): a result is never negative, NaN or a
  // subnormal, zero for x = 0, and otherwise zero only below 2^-14, infinite only from 65520
  // (where rounding reaches 2^16) and else within half a unit in the last place of x 2^-F, and
  // even at exactly half. Values are held in units of 2^-(F + 25).
  `include "ftb_assert.svh"
`ifndef FTB_NO_ASSERT
  logic [127:0] in_value;
  logic [127:0] out_value;
  logic [127:0] out_half_ulp;
  logic [127:0] out_min;
  logic [127:0] out_max;

  // the exact values that round to the result, [out_min, out_max]
  assign in_value = 128'(x_i) << 25;
  assign out_value = 128'({1'b1, y_o[9:0]}) << (32'(y_o[14:10]) + Frac);
  assign out_half_ulp = 128'd1 << (32'(y_o[14:10]) + Frac - 1);
  assign out_min = (y_o[14:0] == '0) ? '0 : (y_o[14:0] == 15'h7C00) ? (128'hFFF0 << (Frac + 25)) :
      out_value - out_half_ulp + 128'(y_o[0]);
  assign out_max = (y_o[14:0] == '0) ? (128'd1 << (Frac + 11)) - 1 : (y_o[14:0] == 15'h7C00) ? '1 :
      out_value + out_half_ulp - 128'(y_o[0]);
`endif
  `FTB_ASSERT_COMB(positive, !y_o[15])
  `FTB_ASSERT_COMB(not_nan, (y_o[14:10] != 5'h1F) || (y_o[9:0] == '0))
  `FTB_ASSERT_COMB(not_subnormal, (y_o[14:10] != '0) || (y_o[9:0] == '0))
  `FTB_ASSERT_COMB(zero_of_zero, (x_i != '0) || (y_o == '0))
  `FTB_ASSERT_COMB(value_of_input, (in_value >= out_min) && (in_value <= out_max))
  `FTB_ASSERT_COMB(output_known, $isunknown(x_i) || !$isunknown(y_o))

endmodule
