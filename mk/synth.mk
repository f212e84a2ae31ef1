# ============================================================================
# synth.mk : ASAP7 synthesis and pre-placement timing
# ============================================================================

SYNTH_DIR      ?= $(BUILD)/synth
SYNTH_CORES    ?= 3
SYNTH_SNAPSHOT := $(SYNTH_DIR)/rtl_snapshot
SYNTH_PATHS    ?= 3

# SNAPSHOT=keep reuses the RTL copy of the previous run, for example to
# synthesize a unit from the same RTL as a full run that is still going.
SNAPSHOT ?= fresh

SYNTH_FLOW = TERM=xterm $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/config.mk) \
  WORK_HOME=$(abspath $(SYNTH_DIR)) \
  CFY_RTL=$(abspath $(SYNTH_SNAPSHOT)) \
  NUM_CORES=$(SYNTH_CORES)

# ----------------------------------------------------------------------------
# Timing script
# ----------------------------------------------------------------------------

# Reset pins, and paths from the reset synchronizer, are not timed here
# because the reset net is unbuffered until placement. Every top-level
# instance gets its own path group (by end point), so that each unit reports
# its worst paths even when another unit fails by more.
define SYNTH_STA_TCL
source $$::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc
set sta_recovery_removal_checks_enabled 0
set reset_sync [get_cells -quiet *rst_sync.sync_q*]
if {[llength $$reset_sync] > 0} {
  set_false_path -from $$reset_sync
}

set groups [dict create]
foreach cell [get_cells *] {
  if {[regexp {^([A-Za-z_][A-Za-z0-9_]*)(\\?\[[0-9]+\\?\])*\.} [get_full_name $$cell] -> name]} {
    dict lappend groups $$name $$cell
  }
}
dict for {name cells} $$groups {
  group_path -name $$name -to $$cells
}

set rpt $$::env(REPORTS_DIR)/cfy_timing.rpt
set fh [open $$rpt w]
puts $$fh "design $$::env(DESIGN_NAME)"
foreach corner $$::env(CORNERS) {
  set scene [sta::find_scene $$corner]
  puts $$fh "corner $$corner"
  puts $$fh "worst setup [sta::format_time [sta::worst_slack_scene $$scene max] 1]"
  puts $$fh "worst hold [sta::format_time [sta::worst_slack_scene $$scene min] 1]"
  puts $$fh "tns [sta::format_time [sta::total_negative_slack_scene_cmd $$scene max] 1]"
  close $$fh
  report_checks -path_delay max -scenes $$corner -group_path_count $(SYNTH_PATHS) \
    -endpoint_path_count 1 -no_line_splits -digits 1 >> $$rpt
  set fh [open $$rpt a]
}
puts $$fh "end"
close $$fh
endef
export SYNTH_STA_TCL

# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------

.PHONY: synth synth-unit synth-snapshot

synth-snapshot:
	@[[ -n "$${FLOW_HOME:-}" && -f "$${FLOW_HOME}/Makefile" ]] || { echo "synth: FLOW_HOME is not set" >&2; exit 1; }
	@mkdir -p $(SYNTH_SNAPSHOT)
	@if [[ "$(SNAPSHOT)" == keep && -f $(SYNTH_SNAPSHOT)/pkg/cfy_pkg.sv ]]; then \
	  echo "synth: reusing $(SYNTH_SNAPSHOT)"; \
	else \
	  rsync -a --delete rtl/ $(SYNTH_SNAPSHOT)/; \
	fi

# $(call synth_run,DESIGN,UNIT)
synth_run = \
  $(SYNTH_FLOW) CFY_UNIT=$(2) synth && \
  printf '%s\n' "$$SYNTH_STA_TCL" | \
    $(SYNTH_FLOW) CFY_UNIT=$(2) run RUN_SCRIPT=/dev/stdin RUN_LOG_NAME_STEM=cfy_timing >/dev/null && \
  $(PYTHON) syn/report.py $(SYNTH_DIR)/reports/asap7/$(1)/base

synth: synth-snapshot
	$(call synth_run,cfy_top,)

synth-unit: synth-snapshot
	@[[ -n "$(UNIT)" ]] || { echo "synth-unit: set UNIT=name (for example UNIT=cfy_mpu)" >&2; exit 1; }
	$(call synth_run,$(UNIT),$(UNIT))
