// ============================================================================
// bdt_assert.svh : assertion macros for RTL modules
// ============================================================================

`ifndef BDT_ASSERT_SVH
`define BDT_ASSERT_SVH

// Concurrent assertions are simulation-only; synthesis and elaboration skip them.
`ifndef SYNTHESIS
`define BDT_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

`define BDT_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assume property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("%m: assumption %s failed", `"name`");

`define BDT_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : cover property (@(posedge clk) disable iff (!rst_n) (prop));

// Checked once at elaboration
`define BDT_ASSERT_INIT(name, cond) \
  initial begin : name \
    if (!(cond)) $fatal(1, "%m: elaboration check %s failed", `"name`"); \
  end
`else
`define BDT_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define BDT_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni)
`define BDT_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define BDT_ASSERT_INIT(name, cond)
`endif

`endif
