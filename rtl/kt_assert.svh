// Assertion macros shared by every kt_ module.
`ifndef KT_ASSERT_SVH
`define KT_ASSERT_SVH

// Clock and reset default to the module's clk_i and rst_ni. PROP may be any
// property. Under KT_FORMAL only the boolean forms below are kept, because the
// prover takes a clocked assertion of one expression.
`ifndef SYNTHESIS
`ifndef KT_FORMAL

`define KT_ASSERT(NAME, PROP, CLK = clk_i, RST_N = rst_ni) \
  NAME: assert property (@(posedge CLK) disable iff (!(RST_N)) (PROP)) \
    else $error("assertion %m failed");

`define KT_ASSUME(NAME, PROP, CLK = clk_i, RST_N = rst_ni) \
  NAME: assume property (@(posedge CLK) disable iff (!(RST_N)) (PROP)) \
    else $error("assumption %m failed");

`define KT_COVER(NAME, PROP, CLK = clk_i, RST_N = rst_ni) \
  NAME: cover property (@(posedge CLK) disable iff (!(RST_N)) (PROP));

// Boolean invariant, checked every cycle out of reset
`define KT_ASSERT_ALWAYS(NAME, EXPR, CLK = clk_i, RST_N = rst_ni) \
  `KT_ASSERT(NAME, EXPR, CLK, RST_N)

`define KT_ASSERT_KNOWN(NAME, SIG, CLK = clk_i, RST_N = rst_ni) \
  `KT_ASSERT(NAME, !$isunknown(SIG), CLK, RST_N)

`else  // KT_FORMAL

`define KT_ASSERT(NAME, PROP, CLK = clk_i, RST_N = rst_ni)
`define KT_ASSUME(NAME, PROP, CLK = clk_i, RST_N = rst_ni)
`define KT_COVER(NAME, PROP, CLK = clk_i, RST_N = rst_ni)
`define KT_ASSERT_KNOWN(NAME, SIG, CLK = clk_i, RST_N = rst_ni)

`define KT_ASSERT_ALWAYS(NAME, EXPR, CLK = clk_i, RST_N = rst_ni) \
  always @(posedge CLK) if (RST_N) NAME: assert (EXPR);

`endif  // KT_FORMAL
`else  // SYNTHESIS

`define KT_ASSERT(NAME, PROP, CLK = clk_i, RST_N = rst_ni)
`define KT_ASSUME(NAME, PROP, CLK = clk_i, RST_N = rst_ni)
`define KT_COVER(NAME, PROP, CLK = clk_i, RST_N = rst_ni)
`define KT_ASSERT_ALWAYS(NAME, EXPR, CLK = clk_i, RST_N = rst_ni)
`define KT_ASSERT_KNOWN(NAME, SIG, CLK = clk_i, RST_N = rst_ni)

`endif  // SYNTHESIS

`endif  // KT_ASSERT_SVH
