`verilator_config
// ============================================================================
// lint_waivers.vlt : lint waivers, each with its reason
// ============================================================================

// A comment must not start with the tool's name, which is read as a pragma.

// Package constants and types are shared by many modules; a given build (a
// unit bench, a single-cell lint) uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"

// The reset synchronizer's stages shift on the clock, and the last one is the
// asynchronous reset of the design, so the tool sees both uses on sync_q.
lint_off -rule SYNCASYNCNET -file "*rtl/common/cfy_rst_sync.sv"
