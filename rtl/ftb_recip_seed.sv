module ftb_recip_seed (
    input  logic [ 5:0] index_i,
    output logic [15:0] seed_o
);

  always_comb begin
    unique case (index_i)
      6'd0:  seed_o = 16'd65028;
      6'd1:  seed_o = 16'd64035;
      6'd2:  seed_o = 16'd63072;
      6'd3:  seed_o = 16'd62138;
      6'd4:  seed_o = 16'd61231;
      6'd5:  seed_o = 16'd60350;
      6'd6:  seed_o = 16'd59494;
      6'd7:  seed_o = 16'd58662;
      6'd8:  seed_o = 16'd57852;
      6'd9:  seed_o = 16'd57065;
      6'd10: seed_o = 16'd56299;
      6'd11: seed_o = 16'd55554;
      6'd12: seed_o = 16'd54828;
      6'd13: seed_o = 16'd54120;
      6'd14: seed_o = 16'd53431;
      6'd15: seed_o = 16'd52759;
      6'd16: seed_o = 16'd52103;
      6'd17: seed_o = 16'd51464;
      6'd18: seed_o = 16'd50840;
      6'd19: seed_o = 16'd50231;
      6'd20: seed_o = 16'd49637;
      6'd21: seed_o = 16'd49056;
      6'd22: seed_o = 16'd48489;
      6'd23: seed_o = 16'd47935;
      6'd24: seed_o = 16'd47393;
      6'd25: seed_o = 16'd46864;
      6'd26: seed_o = 16'd46346;
      6'd27: seed_o = 16'd45839;
      6'd28: seed_o = 16'd45344;
      6'd29: seed_o = 16'd44859;
      6'd30: seed_o = 16'd44384;
      6'd31: seed_o = 16'd43919;
      6'd32: seed_o = 16'd43464;
      6'd33: seed_o = 16'd43019;
      6'd34: seed_o = 16'd42582;
      6'd35: seed_o = 16'd42154;
      6'd36: seed_o = 16'd41734;
      6'd37: seed_o = 16'd41323;
      6'd38: seed_o = 16'd40920;
      6'd39: seed_o = 16'd40525;
      6'd40: seed_o = 16'd40137;
      6'd41: seed_o = 16'd39756;
      6'd42: seed_o = 16'd39383;
      6'd43: seed_o = 16'd39017;
      6'd44: seed_o = 16'd38657;
      6'd45: seed_o = 16'd38304;
      6'd46: seed_o = 16'd37958;
      6'd47: seed_o = 16'd37617;
      6'd48: seed_o = 16'd37283;
      6'd49: seed_o = 16'd36954;
      6'd50: seed_o = 16'd36631;
      6'd51: seed_o = 16'd36314;
      6'd52: seed_o = 16'd36003;
      6'd53: seed_o = 16'd35696;
      6'd54: seed_o = 16'd35395;
      6'd55: seed_o = 16'd35099;
      6'd56: seed_o = 16'd34808;
      6'd57: seed_o = 16'd34521;
      6'd58: seed_o = 16'd34239;
      6'd59: seed_o = 16'd33962;
      6'd60: seed_o = 16'd33689;
      6'd61: seed_o = 16'd33421;
      6'd62: seed_o = 16'd33157;
      6'd63: seed_o = 16'd32897;
    endcase
  end

  // checks, from the specification's formula and not from the table above: RECIP_SEED[k] is
  // floor(2^16 / (1 + (k + 0.5) / 64) + 0.5) = floor((2^24 + 129 + 2 k) / (258 + 4 k)). The seed
  // of k serves m in [2^15 + 2^9 k, 2^15 + 2^9 k + 511], x = m 2^-15, and lies within 2^-7 of
  // 1 / x there (0.00776 at most), |seed m - 2^31| <= 2^24, at both ends as seed m is linear in m
  `include "ftb_assert.svh"
`ifndef FTB_NO_ASSERT
  localparam longint Exact = 64'sd1 <<< 31;
  localparam longint Slack = 64'sd1 <<< 24;

  logic   known;
  longint index;
  longint seed;
  longint formula;
  longint m_first;
  longint m_last;

  assign known   = !$isunknown(index_i);
  assign index   = longint'(index_i);
  assign seed    = longint'(seed_o);
  assign formula = ((64'sd1 <<< 24) + 129 + 2 * index) / (258 + 4 * index);
  assign m_first = (64'sd1 <<< 15) + (index <<< 9);
  assign m_last  = m_first + 511;
`endif
  `FTB_ASSERT_COMB(seed_of_formula, !known || (seed == formula))
  `FTB_ASSERT_COMB(seed_error_first,
                   !known || (seed * m_first inside {[Exact - Slack : Exact + Slack]}))
  `FTB_ASSERT_COMB(seed_error_last,
                   !known || (seed * m_last inside {[Exact - Slack : Exact + Slack]}))

endmodule
