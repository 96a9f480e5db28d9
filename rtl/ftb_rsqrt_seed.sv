module ftb_rsqrt_seed (
    input  logic [ 5:0] index_i,
    output logic [15:0] seed_o
);

  // entries below 16 are never addressed
  always_comb begin
    unique case (index_i)
      6'd16:   seed_o = 16'd64535;
      6'd17:   seed_o = 16'd62664;
      6'd18:   seed_o = 16'd60947;
      6'd19:   seed_o = 16'd59364;
      6'd20:   seed_o = 16'd57898;
      6'd21:   seed_o = 16'd56535;
      6'd22:   seed_o = 16'd55265;
      6'd23:   seed_o = 16'd54076;
      6'd24:   seed_o = 16'd52961;
      6'd25:   seed_o = 16'd51912;
      6'd26:   seed_o = 16'd50923;
      6'd27:   seed_o = 16'd49989;
      6'd28:   seed_o = 16'd49104;
      6'd29:   seed_o = 16'd48265;
      6'd30:   seed_o = 16'd47467;
      6'd31:   seed_o = 16'd46707;
      6'd32:   seed_o = 16'd45983;
      6'd33:   seed_o = 16'd45292;
      6'd34:   seed_o = 16'd44630;
      6'd35:   seed_o = 16'd43997;
      6'd36:   seed_o = 16'd43390;
      6'd37:   seed_o = 16'd42808;
      6'd38:   seed_o = 16'd42248;
      6'd39:   seed_o = 16'd41710;
      6'd40:   seed_o = 16'd41192;
      6'd41:   seed_o = 16'd40693;
      6'd42:   seed_o = 16'd40211;
      6'd43:   seed_o = 16'd39746;
      6'd44:   seed_o = 16'd39297;
      6'd45:   seed_o = 16'd38863;
      6'd46:   seed_o = 16'd38443;
      6'd47:   seed_o = 16'd38036;
      6'd48:   seed_o = 16'd37642;
      6'd49:   seed_o = 16'd37260;
      6'd50:   seed_o = 16'd36889;
      6'd51:   seed_o = 16'd36529;
      6'd52:   seed_o = 16'd36179;
      6'd53:   seed_o = 16'd35840;
      6'd54:   seed_o = 16'd35509;
      6'd55:   seed_o = 16'd35188;
      6'd56:   seed_o = 16'd34875;
      6'd57:   seed_o = 16'd34571;
      6'd58:   seed_o = 16'd34274;
      6'd59:   seed_o = 16'd33985;
      6'd60:   seed_o = 16'd33703;
      6'd61:   seed_o = 16'd33427;
      6'd62:   seed_o = 16'd33159;
      6'd63:   seed_o = 16'd32897;
      default: seed_o = '0;
    endcase
  end

  // checks of entries 16 to 63, from the specification's formula and not from the table above:
  // RSQRT_SEED[i] = s = floor(2^16 / sqrt((i + 0.5) / 16) + 0.5) exactly when
  // (2 s - 1)^2 (2 i + 1) <= 2^39 < (2 s + 1)^2 (2 i + 1). The seed of i serves m in
  // [2^10 i, 2^10 i + 1023], v = m 2^-14, and lies within 2^-6 of 1 / sqrt(v) there (0.0153 at
  // most): s^2 m between 2^46 (1 - 2^-6)^2 and 2^46 (1 + 2^-6)^2, at both ends as it rises with m
  `include "ftb_assert.svh"
`ifndef FTB_NO_ASSERT
  localparam longint Root = 64'sd1 <<< 39;
  localparam longint High = (64'sd1 <<< 46) + (64'sd1 <<< 41) + (64'sd1 <<< 34);
  localparam longint Low = (64'sd1 <<< 46) - (64'sd1 <<< 41) + (64'sd1 <<< 34);

  logic   addressed;
  longint index;
  longint seed;
  longint below;
  longint above;
  longint square_first;
  longint square_last;

  assign addressed    = !$isunknown(index_i) && (index_i >= 6'd16);
  assign index        = longint'(index_i);
  assign seed         = longint'(seed_o);
  assign below        = (2 * seed - 1) * (2 * seed - 1) * (2 * index + 1);
  assign above        = (2 * seed + 1) * (2 * seed + 1) * (2 * index + 1);
  assign square_first = seed * seed * (index <<< 10);
  assign square_last  = seed * seed * ((index <<< 10) + 1023);
`endif
  `FTB_ASSERT_COMB(seed_of_formula, !addressed || ((below <= Root) && (above > Root)))
  `FTB_ASSERT_COMB(seed_error, !addressed || ((square_first >= Low) && (square_last <= High)))

endmodule
