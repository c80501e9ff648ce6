// Assertion macros shared by every module of the block.
`ifndef VY_ASSERT_SVH
`define VY_ASSERT_SVH

`ifndef SYNTHESIS
`ifndef VY_NO_ASSERT
`define VY_ASSERTIONS_ON
`endif
`endif

`ifdef VY_ASSERTIONS_ON

// Concurrent property checked on every rising edge outside reset
`define VY_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

// Signal known outside reset
`define VY_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  `VY_ASSERT(name, !$isunknown(sig), clk, rst_n)

// Valid held until ready
`define VY_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni) \
  `VY_ASSERT(name, (valid) && !(ready) |=> (valid) && $stable(payload), clk, rst_n)

`define VY_ASSERT_INIT(name, expr) \
  initial begin : name \
    assert (expr) else $error("%m: initial check %s failed", `"name`"); \
  end

`define VY_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`else

`define VY_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define VY_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define VY_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni)
`define VY_ASSERT_INIT(name, expr)
`define VY_COVER(name, prop, clk = clk_i, rst_n = rst_ni)

`endif

`endif
