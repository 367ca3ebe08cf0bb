`ifndef NB_ASSERT_SVH
`define NB_ASSERT_SVH

// concurrent checks, compiled out for synthesis
`ifndef SYNTHESIS
`define NB_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
  else $error("%m: assertion %s failed", `"name`");

`define NB_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  `NB_ASSERT(name, !$isunknown(sig), clk, rst_n)

`define NB_ASSERT_NEVER(name, cond, clk = clk_i, rst_n = rst_ni) \
  `NB_ASSERT(name, !(cond), clk, rst_n)

`define NB_ASSERT_ONEHOT0(name, sig, clk = clk_i, rst_n = rst_ni) \
  `NB_ASSERT(name, $onehot0(sig), clk, rst_n)

`define NB_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`define NB_ASSERT_INIT(name, cond) \
  initial begin : name \
    assert (cond) else $fatal(1, "%m: parameter check %s failed", `"name`"); \
  end
`else
`define NB_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define NB_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define NB_ASSERT_NEVER(name, cond, clk = clk_i, rst_n = rst_ni)
`define NB_ASSERT_ONEHOT0(name, sig, clk = clk_i, rst_n = rst_ni)
`define NB_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define NB_ASSERT_INIT(name, cond)
`endif

`endif
