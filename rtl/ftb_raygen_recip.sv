module ftb_raygen_recip
  import ftb_pkg::*;
  import ftb_raygen_pkg::*;
(
    input  logic             clk_i,
    input  logic [FIX_W-1:0] dir_i,
    output logic [INV_W-1:0] inv_o,
    output logic             parallel_o
);

  localparam int unsigned Steps = 2;
  localparam int unsigned StepLatency = 4;
  localparam int unsigned ParallelLimit = 1 << 10;
  localparam int unsigned MinExp = 10;
  localparam int unsigned InvShift = 22 - MinExp;
  localparam int unsigned InvMagW = SEED_W + InvShift;

  logic [    FIX_W-1:0] mag_q;
  logic                 neg_q;
  logic [    FIX_W-1:0] exp_mag_q;
  logic [DIR_EXP_W-1:0] exp_q;
  logic                 exp_neg_q;
  logic                 exp_parallel_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [   FIX_W+14:0] m_wide;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [   SEED_W-1:0] seed;
  logic [   SEED_W-1:0] m_q;
  logic [   SEED_W-1:0] seed_y_q;
  logic [DIR_EXP_W-1:0] late_exp;
  logic                 late_neg;
  logic                 late_parallel;
  logic [  InvMagW-1:0] inv_mag;
  logic [    INV_W-1:0] inv_q;
  logic                 inv_parallel_q;

  // magnitude
  always_ff @(posedge clk_i) begin
    neg_q <= dir_i[FIX_W-1];
    mag_q <= dir_i[FIX_W-1] ? FIX_W'(-$signed(dir_i)) : dir_i;
  end

  // e = bitlen(a) - 1 and the parallel test
  always_ff @(posedge clk_i) begin
    exp_mag_q      <= mag_q;
    exp_q          <= top_bit_dir(mag_q);
    exp_neg_q      <= neg_q;
    exp_parallel_q <= mag_q < FIX_W'(ParallelLimit);
  end

  // m = shift(a, 15 - e), then the seed
  assign m_wide = {exp_mag_q, 15'b0} >> exp_q;

  ftb_recip_seed u_seed (
      .index_i(m_wide[SEED_W-2:SEED_W-1-SEED_IDX_W]),
      .seed_o (seed)
  );

  always_ff @(posedge clk_i) begin
    m_q      <= m_wide[SEED_W-1:0];
    seed_y_q <= seed;
  end

  // newton steps, b = m y >> 15, c = 2^17 - b, y = y c >> 16, each product taken in two stages
  logic [SEED_W-1:0] step_m[Steps+1];
  logic [SEED_W-1:0] step_y[Steps+1];

  assign step_m[0] = m_q;
  assign step_y[0] = seed_y_q;

  for (genvar n = 0; n < Steps; n++) begin : g_step
    logic [  SEED_W-1:0] a_m_q;
    logic [  SEED_W-1:0] a_y_q;
    logic [  SEED_W+7:0] a_low_q;
    logic [  SEED_W+7:0] a_high_q;
    logic [  SEED_W-1:0] b_m_q;
    logic [  SEED_W-1:0] b_y_q;
    logic [    SEED_W:0] b_q;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [2*SEED_W-1:0] scaled;
    /* verilator lint_on UNUSEDSIGNAL */

    assign scaled = (2 * SEED_W)'(a_low_q) + ((2 * SEED_W)'(a_high_q) << 8);

    always_ff @(posedge clk_i) begin
      a_m_q    <= step_m[n];
      a_y_q    <= step_y[n];
      a_low_q  <= step_m[n] * step_y[n][7:0];
      a_high_q <= step_m[n] * step_y[n][SEED_W-1:8];

      b_m_q <= a_m_q;
      b_y_q <= a_y_q;
      b_q   <= scaled[2*SEED_W-1:15];
    end

    ftb_raygen_newton_scale #(
        .Base (2),
        .Shift(16)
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
      .Width(DIR_EXP_W + 2),
      .Depth(1 + Steps * StepLatency)
  ) u_exp_delay (
      .clk_i(clk_i),
      .in_i ({exp_q, exp_neg_q, exp_parallel_q}),
      .out_o({late_exp, late_neg, late_parallel})
  );

  // inv = shift(y, 22 - e) with e at least 10, negated for a negative axis
  assign inv_mag = {step_y[Steps], InvShift'(0)} >> (late_exp - DIR_EXP_W'(MinExp));

  always_ff @(posedge clk_i) begin
    if (late_parallel) begin
      inv_q <= '0;
    end else if (late_neg) begin
      inv_q <= INV_W'(-$signed({1'b0, inv_mag}));
    end else begin
      inv_q <= INV_W'(inv_mag);
    end
    inv_parallel_q <= late_parallel;
  end

  assign inv_o      = inv_q;
  assign parallel_o = inv_parallel_q;

  // checks. m = shift(a, 15 - e) of the direction of three edges before (Camera in the
  // specification). Each step's y lies within a relative error e of 2^31 / m of its m,
  // |y m - 2^31| <= 2^31 e: e = 2^-7 for the seed, 2^-13 after the first step and 2^-15 after the
  // second. These were found over every m in [2^15, 2^16) by the specification's arithmetic
  // (0.0078, 0.000073 and 0.000021 at most), against the analytic 2^-7 of the seed, e^2 of a step
  // and the steps' truncation. m = 0 (a zero direction) has no bound. The output, of the direction
  // of twelve edges before, is parallel exactly when |d| < 2^10, and then zero; otherwise inv d
  // lies within 2^-14 of 2^38, 4.5e-5 at most over every |d| in [2^10, 2^23], which also gives
  // inv the sign of d.
  `include "ftb_assert.svh"
`ifndef FTB_NO_ASSERT
  localparam longint Exact = 64'sd1 <<< 31;
  localparam longint Slack[Steps+1] = '{64'sd1 <<< 24, 64'sd1 <<< 18, 64'sd1 <<< 16};
  localparam longint InvExact = 64'sd1 <<< 38;
  localparam longint InvSlack = 64'sd1 <<< 24;

  logic                in_known;
  longint              dir;
  longint              dir_mag;
  int                  e;
  logic   [SEED_W-1:0] m_ref;
  logic                parallel;
  longint              inv;

  assign in_known = !$isunknown(dir_i);
  assign dir      = longint'($signed(dir_i));
  assign dir_mag  = (dir < 0) ? -dir : dir;
  assign e        = $clog2(dir_mag + 1) - 1;
  assign m_ref    = (dir_mag == 0) ? '0 : SEED_W'((dir_mag <<< 15) >>> e);
  assign parallel = dir_mag < 1024;
  assign inv      = longint'($signed(inv_o));
`endif
  `FTB_ASSERT_NORST(m_of_dir, ##3 $past(in_known, 3) |-> step_m[0] == $past(m_ref, 3))
  `FTB_ASSERT_NORST(parallel_of_dir, ##12 $past(in_known, 12) |-> parallel_o == $past(parallel, 12))
  `FTB_ASSERT_NORST(parallel_zero, ##12 parallel_o |-> inv_o == '0)
  `FTB_ASSERT_NORST(inv_error, ##12 $past(in_known, 12) && !parallel_o |-> inv * $past(dir, 12)
                               inside {[InvExact - InvSlack : InvExact + InvSlack]})

  // every step within its bound
`ifndef FTB_NO_ASSERT
  logic [Steps:0] step_close;

  for (genvar n = 0; n <= Steps; n++) begin : g_step_check
    longint product;

    assign product = longint'(step_y[n]) * longint'(step_m[n]);
    assign step_close[n] = (step_m[n] == '0) || ((product >= Exact - Slack[n]) && (product <= Exact + Slack[n]));
  end
`endif
  `FTB_ASSERT_NORST(step_error, ##12 step_close == '1)

endmodule
