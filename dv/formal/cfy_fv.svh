// ============================================================================
// cfy_fv.svh : property macros shared by proofs and benches
// ============================================================================

// Yosys takes immediate assertions only, so the same expression becomes a
// concurrent property when assertions are on for simulation.

`ifndef CFY_FV_SVH
`define CFY_FV_SVH

`include "cfy_assert.svh"

`ifdef CFY_ASSERT_ON

`define CFY_FV_ASSERT(name, expr) \
  `CFY_ASSERT(name, expr)

`define CFY_FV_ASSUME(name, expr) \
  name : assume property (@(posedge clk_i) disable iff (!rst_ni) (expr));

`define CFY_FV_COVER(name, expr) \
  `CFY_COVER(name, expr)

`else

`define CFY_FV_ASSERT(name, expr) \
  always_comb begin \
    if (rst_ni) name : assert (expr); \
  end

`define CFY_FV_ASSUME(name, expr) \
  always_comb begin \
    if (rst_ni) name : assume (expr); \
  end

`define CFY_FV_COVER(name, expr) \
  always_comb begin \
    if (rst_ni) name : cover (expr); \
  end

`endif

`endif  // CFY_FV_SVH
