// Assertion macros shared by every module.
`ifndef LCR_ASSERT_SVH
`define LCR_ASSERT_SVH

// Synthesis and the equivalence flow define LCR_SYNTHESIS, so these vanish there.
`ifndef LCR_SYNTHESIS

// Concurrent property on the core clock, disabled in reset
`define LCR_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("[%m] %s failed", `"name`");

// Signal stays known out of reset
`define LCR_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  `LCR_ASSERT(name, !$isunknown(sig), clk, rst_n)

// At most one bit set
`define LCR_ASSERT_ONEHOT0(name, sig, clk = clk_i, rst_n = rst_ni) \
  `LCR_ASSERT(name, $onehot0(sig), clk, rst_n)

// Valid held with stable payload until ready
`define LCR_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni) \
  name``_hold: assert property (@(posedge clk) disable iff (!(rst_n)) \
    (valid) && !(ready) |=> (valid) && $stable(payload)) \
    else $error("[%m] %s: valid dropped or payload changed before ready", `"name`");

// Immediate check inside procedural code
`define LCR_ASSERT_I(name, expr) \
  name: assert (expr) else $error("[%m] %s failed", `"name`");

// Cover point on the core clock
`define LCR_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`else

`define LCR_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define LCR_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define LCR_ASSERT_ONEHOT0(name, sig, clk = clk_i, rst_n = rst_ni)
`define LCR_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni)
`define LCR_ASSERT_I(name, expr)
`define LCR_COVER(name, prop, clk = clk_i, rst_n = rst_ni)

`endif

`endif
