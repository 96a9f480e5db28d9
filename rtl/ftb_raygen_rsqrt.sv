module ftb_raygen_rsqrt
  import ftb_pkg::*;
  import ftb_raygen_pkg::*;
(
    input  logic                clk_i,
    input  logic [    N2_W-1:0] n2_i,
    output logic [  SEED_W-1:0] y_o,
    output logic [N2_EXP_W-2:0] j_o
);

  localparam int unsigned Steps = 2;
  localparam int unsigned StepLatency = 4;
  localparam int unsigned ShiftW = N2_W + 14;

  logic [    N2_W-1:0] n2_q;
  logic [N2_EXP_W-2:0] j_q;
  logic [  SEED_W-1:0] m_q;
  logic [  SEED_W-1:0] seed;
  logic [  SEED_W-1:0] seed_y_q;
  // only the top of the exponent and the low bits of the shift are kept
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  ShiftW-1:0] m_wide;
  logic [N2_EXP_W-1:0] top_bit;
  /* verilator lint_on UNUSEDSIGNAL */

  // exponent, j = e >> 1
  assign top_bit = top_bit_n2(n2_i);

  always_ff @(posedge clk_i) begin
    n2_q <= n2_i;
    j_q  <= top_bit[N2_EXP_W-1:1];
  end

  // m = n2 shifted into [2^14, 2^16), then the seed
  assign m_wide = {n2_q, 14'b0} >> {j_q, 1'b0};

  ftb_rsqrt_seed u_seed (
      .index_i(m_wide[SEED_W-1:SEED_W-SEED_IDX_W]),
      .seed_o (seed)
  );

  always_ff @(posedge clk_i) begin
    m_q      <= m_wide[SEED_W-1:0];
    seed_y_q <= seed;
  end

  // newton steps, a = y^2 >> 16, b = m a >> 14, c = 3 2^16 - b, y = y c >> 17
  logic [SEED_W-1:0] step_m[Steps+1];
  logic [SEED_W-1:0] step_y[Steps+1];

  assign step_m[0] = m_q;
  assign step_y[0] = seed_y_q;

  for (genvar n = 0; n < Steps; n++) begin : g_step
    logic [  SEED_W-1:0] a_m_q;
    logic [  SEED_W-1:0] a_y_q;
    logic [  SEED_W-1:0] a_q;
    logic [  SEED_W-1:0] b_m_q;
    logic [  SEED_W-1:0] b_y_q;
    logic [    SEED_W:0] b_q;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [2*SEED_W-1:0] square;
    logic [2*SEED_W-1:0] scaled;
    /* verilator lint_on UNUSEDSIGNAL */

    assign square = step_y[n] * step_y[n];
    assign scaled = a_m_q * a_q;

    always_ff @(posedge clk_i) begin
      a_m_q <= step_m[n];
      a_y_q <= step_y[n];
      a_q   <= square[2*SEED_W-1:16];

      b_m_q <= a_m_q;
      b_y_q <= a_y_q;
      b_q   <= scaled[SEED_W+14:14];
    end

    ftb_raygen_newton_scale #(
        .Base (3),
        .Shift(17)
    ) u_scale (
        .clk_i(clk_i),
        .m_i  (b_m_q),
        .y_i  (b_y_q),
        .b_i  (b_q),
        .m_o  (step_m[n+1]),
        .y_o  (step_y[n+1])
    );
  end

  ftb_raygen_delay #(
      .Width(N2_EXP_W - 1),
      .Depth(1 + Steps * StepLatency)
  ) u_j_delay (
      .clk_i(clk_i),
      .in_i (j_q),
      .out_o(j_o)
  );

  assign y_o = step_y[Steps];

  // checks. j = (bitlen(n2) - 1) >> 1 and m = shift(n2, 14 - 2 j) (Camera in the specification),
  // of the n2 of two edges before at the seed stage and of ten at the outputs. Each step's y lies
  // within a relative error e of 2^23 / sqrt(m) of its m, y^2 m between 2^46 (1 - e)^2 and
  // 2^46 (1 + e)^2: e = 2^-6 for the seed, 2^-11 after the first step and 2^-14 after the second.
  // These were found over every m in [2^14, 2^16) by the specification's arithmetic (0.0153,
  // 0.00036 and 0.000037 at most), against the analytic 2^-6 of the seed, 1.5 e^2 of a step and
  // the steps' truncation. n2 = 0 gives m = 0 and no bound.
  `include "ftb_assert.svh"
`ifndef FTB_NO_ASSERT
  localparam longint Exact = 64'sd1 <<< 46;
  localparam longint High[Steps+1] = '{
      Exact + (64'sd1 <<< 41) + (64'sd1 <<< 34),
      Exact + (64'sd1 <<< 36) + (64'sd1 <<< 24),
      Exact + (64'sd1 <<< 33) + (64'sd1 <<< 18)
  };
  localparam longint Low[Steps+1] = '{
      Exact - (64'sd1 <<< 41) + (64'sd1 <<< 34),
      Exact - (64'sd1 <<< 36) + (64'sd1 <<< 24),
      Exact - (64'sd1 <<< 33) + (64'sd1 <<< 18)
  };

  logic                  n2_known;
  longint                n2;
  int                    e;
  int                    shift;
  logic   [N2_EXP_W-2:0] j_ref;
  logic   [  SEED_W-1:0] m_ref;

  assign n2_known = !$isunknown(n2_i);
  assign n2       = longint'(n2_i);
  assign e        = $clog2(n2 + 1) - 1;
  assign j_ref    = (n2 == 0) ? '0 : (N2_EXP_W - 1)'(e >> 1);
  assign shift    = 14 - 2 * int'(j_ref);
  assign m_ref    = (shift >= 0) ? SEED_W'(n2 <<< shift) : SEED_W'(n2 >>> -shift);
`endif
  `FTB_ASSERT_NORST(m_of_n2, ##2 $past(n2_known, 2) |-> step_m[0] == $past(m_ref, 2))
  `FTB_ASSERT_NORST(j_of_n2, ##10 $past(n2_known, 10) |-> j_o == $past(j_ref, 10))
  `FTB_ASSERT_NORST(m_carried, ##10 $past(n2_known, 10) |-> step_m[Steps] == $past(m_ref, 10))

  // every step within its bound
`ifndef FTB_NO_ASSERT
  logic [Steps:0] step_close;

  for (genvar n = 0; n <= Steps; n++) begin : g_step_check
    longint square;

    assign square = longint'(step_y[n]) * longint'(step_y[n]) * longint'(step_m[n]);
    assign step_close[n] = (step_m[n] == '0) || ((square >= Low[n]) && (square <= High[n]));
  end
`endif
  `FTB_ASSERT_NORST(step_error, ##10 step_close == '1)

endmodule
