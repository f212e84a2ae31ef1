// Comfrey-SCL assertion macros.
//
// Use inside a module body, without a trailing semicolon:
//   `CFY_ASSERT(a_no_ovf, push && !full |=> cnt != 0)
// CFY_ASSERT, CFY_ASSERT_KNOWN, CFY_ASSERT_STABLE_HS, CFY_ASSERT_NEVER and
// CFY_COVER sample on posedge clk_i and are disabled while !rst_ni; the _CLK
// forms take the clock and the active-low reset explicitly.
// The checks exist only when CFY_ASSERT_ON is defined and SYNTHESIS is not
// (Verilator builds and lint define CFY_ASSERT_ON; Yosys/synthesis do not),
// otherwise every macro expands to nothing.
// CFY_ELAB_ASSERT is an elaboration-time parameter check that is always on.
// Properties may use |->, |=>, ##N, $stable, $past and $isunknown. Do not use
// `or`, `within` or [->N]: the Verilator release in use (5.052) accepts them
// but misses failures. Icarus and Yosys/SBY do not take these concurrent
// properties: leave CFY_ASSERT_ON undefined there.

`ifndef CFY_ASSERT_SVH
`define CFY_ASSERT_SVH

`ifdef CFY_ASSERT_ON
`ifndef SYNTHESIS
`define CFY_ASSERT_ENABLED
`endif
`endif

// Elaboration-time check in module/generate scope, active in every tool.
// `name` labels the generate block, so use a unique identifier.
`define CFY_ELAB_ASSERT(name, cond, msg) \
  if (!(cond)) begin : name \
    $error(msg); \
  end

`ifdef CFY_ASSERT_ENABLED

`define CFY_ASSERT_CLK(name, clk, rst_n, expr) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (expr)) \
  else begin \
    $error("[CFY_ASSERT] %m: %s", `"expr`"); \
  end

`define CFY_ASSERT(name, expr) \
  `CFY_ASSERT_CLK(name, clk_i, rst_ni, expr)

// Signal has no X/Z bit outside reset.
`define CFY_ASSERT_KNOWN_CLK(name, clk, rst_n, sig) \
  `CFY_ASSERT_CLK(name, clk, rst_n, !$isunknown(sig))

`define CFY_ASSERT_KNOWN(name, sig) \
  `CFY_ASSERT_KNOWN_CLK(name, clk_i, rst_ni, sig)

// Valid/ready handshake: once valid is up and not taken, valid and the payload
// are held until ready.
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
