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

`else

`define FTB_ASSERT(__name, __prop)
`define FTB_ASSERT_CLK(__name, __clk, __rst_n, __prop)
`define FTB_ASSERT_HS(__name, __valid, __ready, __payload)
`define FTB_ASSERT_KNOWN(__name, __sig)
`define FTB_COVER(__name, __prop)

`endif

`endif
