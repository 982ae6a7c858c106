// Assertion macros

`ifndef SMN_ASSERT_SVH
`define SMN_ASSERT_SVH

`ifndef SYNTHESIS
`define SMN_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("assertion %s failed", `"name`");

`define SMN_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  `SMN_ASSERT(name, !$isunknown(sig), clk, rst_n)

`define SMN_ASSERT_VALID_KNOWN(name, valid, sig, clk = clk_i, rst_n = rst_ni) \
  `SMN_ASSERT(name, (valid) |-> !$isunknown(sig), clk, rst_n)

`define SMN_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`define SMN_ASSERT_INIT(name, prop) \
  initial begin : name \
    assert (prop) else $fatal(1, "assertion %s failed", `"name`"); \
  end
`else
`define SMN_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define SMN_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define SMN_ASSERT_VALID_KNOWN(name, valid, sig, clk = clk_i, rst_n = rst_ni)
`define SMN_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define SMN_ASSERT_INIT(name, prop)
`endif

`endif
