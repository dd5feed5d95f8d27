// Assertion macros, on in simulation and lint builds (BJ_ASSERT_ON)
`ifndef BJ_ASSERT_SVH
`define BJ_ASSERT_SVH

`ifdef BJ_ASSERT_ON
`define BJ_ASSERT(name, prop) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: assertion %s failed", `"name`");
`define BJ_ASSERT_KNOWN(name, sig) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (!$isunknown(sig))) \
    else $error("%m: %s is unknown", `"name`");
`define BJ_ASSERT_I(name, expr) \
  always_comb begin : name \
    if (rst_ni === 1'b1) assert (expr) else $error("%m: check %s failed", `"name`"); \
  end
`define BJ_COVER(name, prop) \
  name: cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
`define BJ_ASSERT(name, prop)
`define BJ_ASSERT_KNOWN(name, sig)
`define BJ_ASSERT_I(name, expr)
`define BJ_COVER(name, prop)
`endif

`endif
