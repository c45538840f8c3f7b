// ============================================================================
// aks_assert.svh
// Assertion macros shared by every module
// ============================================================================

`ifndef AKS_ASSERT_SVH
`define AKS_ASSERT_SVH

// Assertions are compiled out of synthesis
`ifdef SYNTHESIS
  `define AKS_ASSERT_OFF
`endif

`ifndef AKS_ASSERT_OFF

// Concurrent property, sampled on clk_i, disabled while rst_ni is low
`define AKS_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("assertion %m.%s failed", `"name`");

// Condition that must never hold
`define AKS_ASSERT_NEVER(name, cond, clk = clk_i, rst_n = rst_ni) \
  `AKS_ASSERT(name, !(cond), clk, rst_n)

// Signal has no X or Z bit out of reset
`define AKS_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  `AKS_ASSERT(name, !$isunknown(sig), clk, rst_n)

// Valid stays high and data stays stable until ready
`define AKS_ASSERT_HANDSHAKE(name, valid, ready, data, clk = clk_i, rst_n = rst_ni) \
  `AKS_ASSERT(name, (valid) && !(ready) |=> (valid) && $stable(data), clk, rst_n)

// Elaboration-time parameter check
`define AKS_ASSERT_STATIC(name, cond) \
  if (!(cond)) begin : name \
    $fatal(1, "static assertion %m failed"); \
  end

`else

`define AKS_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define AKS_ASSERT_NEVER(name, cond, clk = clk_i, rst_n = rst_ni)
`define AKS_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define AKS_ASSERT_HANDSHAKE(name, valid, ready, data, clk = clk_i, rst_n = rst_ni)
`define AKS_ASSERT_STATIC(name, cond)

`endif

`endif
