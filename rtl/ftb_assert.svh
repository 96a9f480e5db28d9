`ifndef FTB_ASSERT_SVH
`define FTB_ASSERT_SVH

// concurrent checks, compiled out for synthesis
`ifndef FTB_NO_ASSERT

`define FTB_ASSERT(__name, __prop) \
  __name: assert property (@(posedge clk_i) disable iff (!rst_ni) (__prop)) \
    else $error("%m: %s", `"__name`");

`define FTB_ASSERT_CLK(__name, __clk, __rst_n, __prop) \
  __name: assert property (@(posedge __clk) disable iff (!__rst_n) (__prop)) \
    else $error("%m: %s", `"__name`");

`define FTB_ASSERT_HS(__name, __valid, __ready, __payload) \
  __name: assert property (@(posedge clk_i) disable iff (!rst_ni) \
    ((__valid) && !(__ready)) |=> ((__valid) && $stable(__payload))) \
    else $error("%m: %s", `"__name`");

`define FTB_ASSERT_KNOWN(__name, __sig) \
  __name: assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(__sig)) \
    else $error("%m: %s", `"__name`");

`define FTB_COVER(__name, __prop) \
  __name: cover property (@(posedge clk_i) disable iff (!rst_ni) (__prop));

// modules with a clock and no reset: on clk_i and never disabled, so a property holds from any
// start state of the registers, or waits with ##n (or an antecedent over n cycles) until the
// stages it reads have been loaded from the inputs
`define FTB_ASSERT_NORST(__name, __prop) \
  __name: assert property (@(posedge clk_i) (__prop)) \
    else $error("%m: %s", `"__name`");

// combinational modules: a deferred immediate assertion, a module item evaluated like an
// always_comb whenever its inputs change and judged once they have settled in the time step
`define FTB_ASSERT_COMB(__name, __expr) \
  __name: assert final (__expr) \
    else $error("%m: %s", `"__name`");

`else

`define FTB_ASSERT(__name, __prop)
`define FTB_ASSERT_CLK(__name, __clk, __rst_n, __prop)
`define FTB_ASSERT_HS(__name, __valid, __ready, __payload)
`define FTB_ASSERT_KNOWN(__name, __sig)
`define FTB_COVER(__name, __prop)
`define FTB_ASSERT_NORST(__name, __prop)
`define FTB_ASSERT_COMB(__name, __expr)

`endif

`endif
