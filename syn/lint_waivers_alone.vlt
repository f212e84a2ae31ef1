`verilator_config
// ============================================================================
// lint_waivers_alone.vlt : waivers for a module built as the top
// ============================================================================

// A module linted or simulated alone takes rst_ni straight from its port.
// Its flops clear on rst_ni asynchronously, and the assertion macros
// (cfy_assert.svh) sample it in `disable iff`, which the tool counts as a
// synchronous use. In cfy_top every module's reset comes from the reset
// synchronizer, and this file is not read there.
lint_off -rule SYNCASYNCNET -file "*" -match "*: 'rst_ni'"
