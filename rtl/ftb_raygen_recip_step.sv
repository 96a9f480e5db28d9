module ftb_raygen_recip_step
  import ftb_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             start_i,
    input  logic [FIX_W-1:0] step_i,
    output logic             ready_o,
    output logic [  FIX_W:0] recip_o
);

  localparam int unsigned CountW = $clog2(FIX_W + 1);

  logic [ FIX_W-1:0] divisor_q;
  logic [ FIX_W-1:0] remainder_q;
  logic [   FIX_W:0] quotient_q;
  logic [CountW-1:0] count_q;
  logic              busy_q;
  logic              ready_q;
  logic [   FIX_W:0] trial;
  logic [   FIX_W:0] trial_left;
  logic              fits;

  // restoring division of 2^24 by the step, one quotient bit a cycle from the top
  assign trial      = {remainder_q, count_q == CountW'(FIX_W)};
  assign trial_left = trial - {1'b0, divisor_q};
  assign fits       = !trial_left[FIX_W];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      divisor_q   <= FIX_W'(1);
      remainder_q <= '0;
      quotient_q  <= '0;
      count_q     <= '0;
      busy_q      <= 1'b0;
      ready_q     <= 1'b0;
    end else if (start_i) begin
      divisor_q   <= (step_i == '0) ? FIX_W'(1) : step_i;
      remainder_q <= '0;
      quotient_q  <= '0;
      count_q     <= CountW'(FIX_W);
      busy_q      <= 1'b1;
      ready_q     <= 1'b0;
    end else if (busy_q) begin
      remainder_q <= fits ? trial_left[FIX_W-1:0] : trial[FIX_W-1:0];
      quotient_q  <= {quotient_q[FIX_W-1:0], fits};
      count_q     <= count_q - 1'b1;
      if (count_q == '0) begin
        busy_q  <= 1'b0;
        ready_q <= 1'b1;
      end
    end
  end

  assign ready_o = ready_q;
  assign recip_o = quotient_q;

  // checks: a ready quotient is floor(2^24 / max(step, 1)) of the step at the start, and the
  // remainder stays below the divisor
  `include "ftb_assert.svh"
`ifndef FTB_NO_ASSERT
  longint divisor_ref;

  assign divisor_ref = longint'(divisor_q);
`endif
  `FTB_ASSERT(remainder_below_divisor, busy_q |-> remainder_q < divisor_q)
  `FTB_ASSERT(
      recip_of_step,
      ready_q |-> (longint'(quotient_q) * divisor_ref <= (64'sd1 <<< FIX_W)) && ((longint'(quotient_q) + 1) * divisor_ref > (64'sd1 <<< FIX_W)))
  `FTB_ASSERT(divisor_of_start, $past(start_i) |-> divisor_q == (($past(step_i)
                                == '0) ? FIX_W'(1) : $past(step_i)))
  `FTB_ASSERT_KNOWN(ready_known, ready_o)

endmodule
