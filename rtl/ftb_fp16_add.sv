module ftb_fp16_add
  import ftb_pkg::*;
(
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

  // order by magnitude
  logic swap;
  logic [FP16_W-1:0] greater;
  logic [ManW-1:0] lesser;
  logic [ExpW-1:0] exp_diff;
  logic subtract;

  // both exponent differences are formed beside the compare, so only a select follows it
  logic [ExpW-1:0] diff_ab;
  logic [ExpW-1:0] diff_ba;

  assign swap = b_i[14:0] > a_i[14:0];
  assign greater = swap ? b_i : a_i;
  assign lesser = swap ? a_i[ManW-1:0] : b_i[ManW-1:0];
  assign diff_ab = a_exp - b_exp;
  assign diff_ba = b_exp - a_exp;
  assign exp_diff = swap ? diff_ba : diff_ab;
  assign subtract = a_i[15] ^ b_i[15];

  // align with guard, round and sticky bits
  logic [LzW-1:0] shift;
  logic [2*ExtW-1:0] lesser_wide;
  logic [ExtW-1:0] greater_ext;
  logic [ExtW-1:0] lesser_ext;

  assign shift = (exp_diff > ExpW'(ExtW)) ? LzW'(ExtW) : LzW'(exp_diff);
  assign lesser_wide = {1'b1, lesser, ExtraW'(0), ExtW'(0)} >> shift;
  assign greater_ext = {1'b1, greater[ManW-1:0], ExtraW'(0)};
  assign lesser_ext = {lesser_wide[2*ExtW-1:ExtW+1], lesser_wide[ExtW] | (|lesser_wide[ExtW-1:0])};

  logic [ExtW:0] sum;

  assign sum = subtract ? {1'b0, greater_ext} - {1'b0, lesser_ext} : {1'b0, greater_ext} + {1'b0, lesser_ext};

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
      if (sum[bit_index]) begin
        lead_zeros = LzW'(ExtW - 1 - bit_index);
      end
    end
  end

  assign shifted = sum[ExtW-1:0] << lead_zeros;

  always_comb begin
    if (sum[ExtW]) begin
      keep     = sum[ExtW-:SigW];
      guard    = sum[ExtraW];
      sticky   = |sum[ExtraW-1:0];
      exp_norm = $signed({2'b00, greater[14:10]}) + ExpSW'(1);
    end else begin
      keep     = shifted[ExtW-1-:SigW];
      guard    = shifted[ExtraW-1];
      sticky   = |shifted[ExtraW-2:0];
      exp_norm = $signed({2'b00, greater[14:10]}) - $signed({2'b00, lead_zeros});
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
    if (a_nan || b_nan || (a_inf && b_inf && subtract)) begin
      y_o = QuietNan;
    end else if (a_inf) begin
      y_o = a_i;
    end else if (b_inf) begin
      y_o = b_i;
    end else if (a_zero && b_zero) begin
      y_o = {a_i[15] & b_i[15], 15'd0};
    end else if (a_zero) begin
      y_o = b_i;
    end else if (b_zero) begin
      y_o = a_i;
    end else if (sum == '0) begin
      y_o = '0;
    end else if (exp_final <= 0) begin
      y_o = {greater[15], 15'd0};
    end else if (exp_final >= $signed(ExpSW'(ExpMax))) begin
      y_o = {greater[15], ExpMax, ManW'(0)};
    end else begin
      y_o = {greater[15], exp_final[ExpW-1:0], rounded[ManW-1:0]};
    end
  end

endmodule
