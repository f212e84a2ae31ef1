# ============================================================================
# pnr.mk : ASAP7 layout and routed timing by unit
# ============================================================================

PNR_DIR      ?= $(BUILD)/pnr
PNR_CORES    ?= 2
PNR_SNAPSHOT := $(PNR_DIR)/rtl_snapshot
PNR_PATHS    ?= 3

# Units laid out whole, smallest first. Units past 40,000 cells need a
# reduced package before they can join this list.
PNR_UNITS ?= cfy_seq cfy_regs cfy_pcms cfy_crc cfy_mask

# Units whose routed netlist also gets the gate-level reset check
GATE_UNITS ?= cfy_seq cfy_regs cfy_pcms

PNR_FLOW = TERM=xterm $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/config.mk) \
  WORK_HOME=$(abspath $(PNR_DIR)) \
  CFY_RTL=$(abspath $(PNR_SNAPSHOT)) \
  NUM_CORES=$(PNR_CORES)

# ----------------------------------------------------------------------------
# Routed timing script
# ----------------------------------------------------------------------------

# Timing uses the extracted parasitics and propagated clocks of the final
# database, so that hold slack is meaningful. Reset paths are timed here,
# recovery and removal included. Every top-level instance gets its own path
# group, as in synthesis.
define PNR_STA_TCL
source $$::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $$::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

set groups [dict create]
foreach cell [get_cells *] {
  if {[regexp {^([A-Za-z_][A-Za-z0-9_]*)(\\?\[[0-9]+\\?\])*\.} [get_full_name $$cell] -> name]} {
    dict lappend groups $$name $$cell
  }
}
dict for {name cells} $$groups {
  group_path -name $$name -to $$cells
}

# Signal nets with two or more pins and no routed wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$$net getITerms]] + [llength [$$net getBTerms]]}]
  if {$$pins >= 2 && [$$net getWire] eq "NULL"} {
    incr unrouted
  }
}

set rpt $$::env(REPORTS_DIR)/cfy_pnr.rpt
set fh [open $$rpt w]
puts $$fh "design $$::env(DESIGN_NAME)"
puts $$fh "period [get_property [get_clocks clk] period]"
puts $$fh "unrouted $$unrouted"
foreach corner $$::env(CORNERS) {
  set scene [sta::find_scene $$corner]
  puts $$fh "corner $$corner"
  puts $$fh "worst setup [sta::format_time [sta::worst_slack_scene $$scene max] 1]"
  puts $$fh "worst hold [sta::format_time [sta::worst_slack_scene $$scene min] 1]"
  puts $$fh "tns [sta::format_time [sta::total_negative_slack_scene_cmd $$scene max] 1]"
  close $$fh
  foreach delay {max min} {
    report_checks -path_delay $$delay -scenes $$corner -group_path_count $(PNR_PATHS) \
      -endpoint_path_count 1 -no_line_splits -digits 1 >> $$rpt
  }
  set fh [open $$rpt a]
}
puts $$fh "end"
close $$fh
endef
export PNR_STA_TCL

# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------

.PHONY: pnr pnr-snapshot pnr-report pnr-gate pnr-gate-top

pnr-snapshot:
	@[[ -n "$${FLOW_HOME:-}" && -f "$${FLOW_HOME}/Makefile" ]] || { echo "pnr: FLOW_HOME is not set" >&2; exit 1; }
	@mkdir -p $(PNR_SNAPSHOT)
	@if [[ "$(SNAPSHOT)" == keep && -f $(PNR_SNAPSHOT)/pkg/cfy_pkg.sv ]]; then \
	  echo "pnr: reusing $(PNR_SNAPSHOT)"; \
	else \
	  rsync -a --delete rtl/ $(PNR_SNAPSHOT)/; \
	fi

# $(call pnr_report,UNIT) and $(call pnr_gate,UNIT)
pnr_report = $(PYTHON) syn/report.py --pnr $(PNR_DIR)/reports/asap7/$(1)/base $(PNR_DIR)/logs/asap7/$(1)/base
pnr_gate = $(PYTHON) dv/gate/reset_check.py $(PNR_DIR)/results/asap7/$(1)/base/6_final.v \
  --top $(1) --work $(PNR_DIR)/gate/$(1) --models $(PNR_MODELS)

PNR_MODELS := $(PNR_DIR)/gate/asap7_macro_models.v

$(PNR_MODELS): syn/gen_macro_stubs.py
	@mkdir -p $(@D)
	$(PYTHON) syn/gen_macro_stubs.py --models $@ $(ASAP7_MACROS)

# A unit that fails does not stop the next one. The target fails at the end.
pnr: pnr-snapshot $(PNR_MODELS)
	@fail=; \
	for unit in $(PNR_UNITS); do \
	  echo "pnr: $$unit"; \
	  rm -f $(PNR_DIR)/reports/asap7/$$unit/base/cfy_pnr.rpt; \
	  { $(PNR_FLOW) CFY_UNIT=$$unit finish && \
	    printf '%s\n' "$$PNR_STA_TCL" | \
	      $(PNR_FLOW) CFY_UNIT=$$unit run RUN_SCRIPT=/dev/stdin RUN_LOG_NAME_STEM=cfy_pnr >/dev/null && \
	    $(call pnr_report,$$unit) && \
	    if [[ " $(GATE_UNITS) " == *" $$unit "* ]]; then $(call pnr_gate,$$unit); fi; } || fail+=" $$unit"; \
	done; \
	[[ -z "$$fail" ]] || { echo "pnr: FAIL$$fail" >&2; exit 2; }

# Summary of units already laid out, without running the flow
pnr-report:
	@fail=; \
	for unit in $(PNR_UNITS); do \
	  $(call pnr_report,$$unit) || fail+=" $$unit"; \
	done; \
	[[ -z "$$fail" ]] || { echo "pnr-report: FAIL$$fail" >&2; exit 2; }

# Gate-level reset check of units already laid out
pnr-gate: $(PNR_MODELS)
	@fail=; \
	for unit in $(filter $(GATE_UNITS),$(PNR_UNITS)); do \
	  $(call pnr_gate,$$unit) || fail+=" $$unit"; \
	done; \
	[[ -z "$$fail" ]] || { echo "pnr-gate: FAIL$$fail" >&2; exit 2; }

# Reset check of the full-size netlist written by make synth
pnr-gate-top: $(PNR_MODELS)
	$(PYTHON) dv/gate/reset_check.py $(SYNTH_DIR)/results/asap7/cfy_top/base/1_2_yosys.v \
	  --top cfy_top --work $(PNR_DIR)/gate/cfy_top --models $(PNR_MODELS)
