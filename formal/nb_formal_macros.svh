// empty assertion macros, read ahead of the rtl where the simulation models of the macro
// wrappers are proved, because those are selected by leaving SYNTHESIS undefined
`define NB_ASSERT_SVH
`define NB_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define NB_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define NB_ASSERT_NEVER(name, cond, clk = clk_i, rst_n = rst_ni)
`define NB_ASSERT_ONEHOT0(name, sig, clk = clk_i, rst_n = rst_ni)
`define NB_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define NB_ASSERT_INIT(name, cond)
