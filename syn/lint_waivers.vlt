`verilator_config
// ============================================================================
// lint_waivers.vlt : lint waivers, each with its reason
// ============================================================================

// A comment must not start with the tool's name, which is read as a pragma.

// Package constants and types are shared by many modules; a given build (a
// unit bench, a single-cell lint) uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"

// The assertion macros (cfy_assert.svh) sample rst_ni in `disable iff`, which
// the tool counts as a synchronous use of the asynchronous reset. House style
// is asynchronous active-low reset on every flop, so a real mixed use is left
// to review.
lint_off -rule SYNCASYNCNET
