module ftb_raygen_newton_scale
  import ftb_raygen_pkg::*;
#(
    parameter int unsigned Base  = 2,
    parameter int unsigned Shift = 16
) (
    input  logic              clk_i,
    input  logic [SEED_W-1:0] m_i,
    input  logic [SEED_W-1:0] y_i,
    input  logic [  SEED_W:0] b_i,
    output logic [SEED_W-1:0] m_o,
    output logic [SEED_W-1:0] y_o
);

  localparam int unsigned LowW = SEED_W + 8;
  localparam int unsigned HighW = (Base == 2) ? SEED_W + 9 : SEED_W + 10;
  localparam int unsigned ProductW = HighW + 8;

  if (Base != 2 && Base != 3) begin : g_base_check
    $fatal(1, "Base must be 2 or 3");
  end

  logic [  SEED_W-1:0] c_m_q;
  logic [    LowW-1:0] c_low_q;
  logic [   HighW-1:0] c_high_q;
  logic [  SEED_W-1:0] d_m_q;
  logic [  SEED_W-1:0] d_y_q;
  logic [         7:0] b_low_inv;
  logic [  SEED_W-8:0] b_high_inv;
  logic [   HighW-1:0] high;
  logic [  SEED_W-1:0] scaled;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ProductW-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */

  // y c in two parts, as Base 2^16 - b = 256 (~b[16:8] + (Base - 2) 256) + ~b[7:0] + 1. At b = 0
  // this gives (Base - 2) 2^16, so Base 3 is only right for b > 0. The square root's b is 0 only
  // when n2 is 0, whose ray misses with a zero direction whatever y is.
  assign b_low_inv  = ~b_i[7:0];
  assign b_high_inv = ~b_i[SEED_W:8];

  if (Base == 2) begin : g_high_two
    assign high = y_i * b_high_inv;
  end else begin : g_high_three
    assign high = y_i * b_high_inv + (HighW'(y_i) << 8);
  end

  always_ff @(posedge clk_i) begin
    c_m_q    <= m_i;
    c_low_q  <= y_i * b_low_inv + LowW'(y_i);
    c_high_q <= high;
  end

  // sum and shift
  assign product = ProductW'(c_low_q) + (ProductW'(c_high_q) << 8);

  if (Base == 2) begin : g_wrap
    logic c_zero_q;

    always_ff @(posedge clk_i) begin
      c_zero_q <= b_i == '0;
    end

    // c is kept in 17 bits, so it wraps to 0 when b is 0
    assign scaled = c_zero_q ? '0 : product[Shift+SEED_W-1:Shift];
  end else begin : g_no_wrap
    assign scaled = product[Shift+SEED_W-1:Shift];
  end

  always_ff @(posedge clk_i) begin
    d_m_q <= c_m_q;
    d_y_q <= scaled;
  end

  assign m_o = d_m_q;
  assign y_o = d_y_q;

  // checks against the inputs of two edges before: y is (y c) >> Shift in 16 bits with
  // c = Base 2^16 - b, taken in 17 bits for Base 2 and, for Base 3, checked only at b > 0 (see
  // above); m is carried. The callers check that the result fits (the error bound of the step).
  `include "ftb_assert.svh"
`ifndef FTB_NO_ASSERT
  logic                in_known;
  logic                checked;
  longint              c;
  logic   [SEED_W-1:0] y_ref;

  assign in_known = !$isunknown({m_i, y_i, b_i});
  assign checked = in_known && ((Base == 2) || (b_i != '0));
  assign c = (Base == 2) ? longint'(17'(18'h2_0000 - 18'(b_i))) : 64'sd196608 - longint'(b_i);
  assign y_ref = SEED_W'((longint'(y_i) * c) >>> Shift);
`endif
  `FTB_ASSERT_NORST(y_of_step, ##2 $past(checked, 2) |-> y_o == $past(y_ref, 2))
  `FTB_ASSERT_NORST(m_carried, ##2 $past(in_known, 2) |-> m_o == $past(m_i, 2))

endmodule
