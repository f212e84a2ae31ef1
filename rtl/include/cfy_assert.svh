// ============================================================================
// cfy_assert.svh : assertion macros
// ============================================================================

`ifndef CFY_ASSERT_SVH
`define CFY_ASSERT_SVH

`ifdef CFY_ASSERT_ON
`ifndef SYNTHESIS
`define CFY_ASSERT_ENABLED
`endif
`endif

// Elaboration check, on in every tool
`define CFY_ELAB_ASSERT(name, cond, msg) \
  if (!(cond)) begin : name \
    $error(msg); \
  end

`ifdef CFY_ASSERT_ENABLED

// Concurrent properties. Verilator 5.052 accepts "or", "within" and [->N]
// but misses their failures, so properties must not use them.
`define CFY_ASSERT_CLK(name, clk, rst_n, expr) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (expr)) \
  else begin \
    $error("[CFY_ASSERT] %m: %s", `"expr`"); \
  end

`define CFY_ASSERT(name, expr) \
  `CFY_ASSERT_CLK(name, clk_i, rst_ni, expr)

// No X or Z outside reset
`define CFY_ASSERT_KNOWN_CLK(name, clk, rst_n, sig) \
  `CFY_ASSERT_CLK(name, clk, rst_n, !$isunknown(sig))

`define CFY_ASSERT_KNOWN(name, sig) \
  `CFY_ASSERT_KNOWN_CLK(name, clk_i, rst_ni, sig)

// Valid and payload held until ready
`define CFY_ASSERT_STABLE_HS_CLK(name, clk, rst_n, valid, ready, payload) \
  `CFY_ASSERT_CLK(name, clk, rst_n, (valid) && !(ready) |=> (valid) && $stable(payload))

`define CFY_ASSERT_STABLE_HS(name, valid, ready, payload) \
  `CFY_ASSERT_STABLE_HS_CLK(name, clk_i, rst_ni, valid, ready, payload)

`define CFY_ASSERT_NEVER_CLK(name, clk, rst_n, expr) \
  `CFY_ASSERT_CLK(name, clk, rst_n, !(expr))

`define CFY_ASSERT_NEVER(name, expr) \
  `CFY_ASSERT_NEVER_CLK(name, clk_i, rst_ni, expr)

`define CFY_COVER_CLK(name, clk, rst_n, expr) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (expr));

`define CFY_COVER(name, expr) \
  `CFY_COVER_CLK(name, clk_i, rst_ni, expr)

`else  // assertions off

`define CFY_ASSERT_CLK(name, clk, rst_n, expr)
`define CFY_ASSERT(name, expr)
`define CFY_ASSERT_KNOWN_CLK(name, clk, rst_n, sig)
`define CFY_ASSERT_KNOWN(name, sig)
`define CFY_ASSERT_STABLE_HS_CLK(name, clk, rst_n, valid, ready, payload)
`define CFY_ASSERT_STABLE_HS(name, valid, ready, payload)
`define CFY_ASSERT_NEVER_CLK(name, clk, rst_n, expr)
`define CFY_ASSERT_NEVER(name, expr)
`define CFY_COVER_CLK(name, clk, rst_n, expr)
`define CFY_COVER(name, expr)

`endif  // CFY_ASSERT_ENABLED

`endif  // CFY_ASSERT_SVH
