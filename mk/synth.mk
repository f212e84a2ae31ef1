# ============================================================================
# synth.mk : ASAP7 synthesis and pre-placement timing
# ============================================================================

SYNTH_DIR      ?= $(BUILD)/synth
SYNTH_CORES    ?= 3
SYNTH_PATHS    ?= 3
SYNTH_REUSE    ?= 1

# SNAPSHOT=keep reuses the RTL copy of the previous run, for example to
# synthesize a unit from the same RTL as a full run that is still going.
SNAPSHOT ?= fresh

# ----------------------------------------------------------------------------
# Size and extra defines
# ----------------------------------------------------------------------------

# REDUCED=1 builds at the package's reduced size (CFY_REDUCED). Its results
# go to their own flow variant, so that whole-size results are kept.
REDUCED      ?= 0
FLOW_DEFINES ?= $(if $(filter 1,$(REDUCED)),-DCFY_REDUCED)
FLOW_VARIANT ?= $(if $(filter 1,$(REDUCED)),reduced,base)

# ----------------------------------------------------------------------------
# Flow invocation
# ----------------------------------------------------------------------------

# $(call cfy_flow,WORK_DIR,CORES) followed by CFY_UNIT=name and flow targets
cfy_flow = TERM=xterm $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/config.mk) \
  WORK_HOME=$(abspath $(1)) \
  CFY_RTL=$(abspath $(1)/rtl_snapshot) \
  CFY_DEFINES='$(FLOW_DEFINES)' \
  FLOW_VARIANT=$(FLOW_VARIANT) \
  NUM_CORES=$(2)

SYNTH_FLOW = $(call cfy_flow,$(SYNTH_DIR),$(SYNTH_CORES))

# $(call flow_snapshot,WORK_DIR,NAME) copies rtl/ for the flow to read
flow_snapshot = \
  [[ -n "$${FLOW_HOME:-}" && -f "$${FLOW_HOME}/Makefile" ]] || { echo "$(2): FLOW_HOME is not set" >&2; exit 1; }; \
  mkdir -p $(1)/rtl_snapshot; \
  if [[ "$(SNAPSHOT)" == keep && -f $(1)/rtl_snapshot/pkg/cfy_pkg.sv ]]; then \
    echo "$(2): reusing $(1)/rtl_snapshot"; \
  else \
    rsync -a --delete rtl/ $(1)/rtl_snapshot/; \
  fi

# $(call flow_sta,FLOW,UNIT,STAGE,PATHS) runs CFY_STA_TCL after synth or pnr
flow_sta = \
  printf 'set cfy_stage %s\nset cfy_paths %s\n%s\n' $(3) $(4) "$$CFY_STA_TCL" | \
    $(1) CFY_UNIT=$(2) run RUN_SCRIPT=/dev/stdin \
      RUN_LOG_NAME_STEM=$(if $(filter synth,$(3)),cfy_timing,cfy_pnr) >/dev/null

# ----------------------------------------------------------------------------
# Timing script
# ----------------------------------------------------------------------------

# Before placement, reset pins and paths from the reset synchronizer are not
# timed because the reset net is still unbuffered. The layout is timed with
# extracted parasitics and propagated clocks, recovery and removal included,
# so that its hold slack is meaningful. A unit's rst_ni carries the
# synchronized reset, and the paths from it (recovery, removal and reset to
# data) are also listed by themselves. Every top-level instance gets its own
# path group (by end point), so that each unit reports its worst paths even
# when another unit fails by more.
define CFY_STA_TCL
source $$::env(SCRIPTS_DIR)/load.tcl

# Design and checks
if {$$cfy_stage eq "synth"} {
  load_design 1_synth.odb 1_synth.sdc
  set sta_recovery_removal_checks_enabled 0
  set reset_sync [get_cells -quiet *rst_sync.sync_q*]
  if {[llength $$reset_sync] > 0} {
    set_false_path -from $$reset_sync
  }
  set delays {max}
  set rpt $$::env(REPORTS_DIR)/cfy_timing.rpt
} else {
  load_design 6_final.odb 6_final.sdc
  read_spef $$::env(RESULTS_DIR)/6_final.spef
  set_propagated_clock [all_clocks]
  set delays {max min}
  set rpt $$::env(REPORTS_DIR)/cfy_pnr.rpt
}

# Path groups
set groups [dict create]
foreach cell [get_cells *] {
  if {[regexp {^([A-Za-z_][A-Za-z0-9_]*)(\\?\[[0-9]+\\?\])*\.} [get_full_name $$cell] -> name]} {
    dict lappend groups $$name $$cell
  }
}
dict for {name cells} $$groups {
  group_path -name $$name -to $$cells
}

# Header
set fh [open $$rpt w]
puts $$fh "design $$::env(DESIGN_NAME)"
if {$$cfy_stage ne "synth"} {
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
  puts $$fh "period [get_property [get_clocks clk] period]"
  puts $$fh "unrouted $$unrouted"
}

# Corners
foreach corner $$::env(CORNERS) {
  set scene [sta::find_scene $$corner]
  puts $$fh "corner $$corner"
  puts $$fh "worst setup [sta::format_time [sta::worst_slack_scene $$scene max] 1]"
  puts $$fh "worst hold [sta::format_time [sta::worst_slack_scene $$scene min] 1]"
  puts $$fh "tns [sta::format_time [sta::total_negative_slack_scene_cmd $$scene max] 1]"
  close $$fh
  foreach delay $$delays {
    report_checks -path_delay $$delay -scenes $$corner -group_path_count $$cfy_paths \
      -endpoint_path_count 1 -no_line_splits -digits 1 >> $$rpt
  }
  set fh [open $$rpt a]
}

# Paths from the synchronized reset of a unit
if {$$cfy_stage ne "synth" && [current_design] ne "cfy_top"} {
  foreach corner $$::env(CORNERS) {
    foreach delay {max min} {
      puts $$fh "reset $$corner $$delay"
      close $$fh
      report_checks -path_delay $$delay -scenes $$corner -from [get_ports rst_ni] \
        -group_path_count $$cfy_paths -endpoint_path_count 1 -no_line_splits -digits 1 >> $$rpt
      set fh [open $$rpt a]
    }
  }
}
puts $$fh "end"
close $$fh
endef
export CFY_STA_TCL

# ----------------------------------------------------------------------------
# Units of the bottom-up run
# ----------------------------------------------------------------------------

# Every module that cfy_top instantiates, except the common cells, which stay
# in the top's own logic. Braces are used because the pattern holds an
# unpaired parenthesis.
SYNTH_UNITS ?= ${filter-out $(COMMON_CELLS),${shell sed -nE 's/^\s*(cfy_\w+)\s+(\#|u_\w+\s*\().*/\1/p' rtl/shell/cfy_top.sv}}

# Units synthesized at a time. Four kept the yosys and abc processes below
# 5 GB together on the release 1.1 RTL, and the run is as long as cfy_path
# alone, so more would not shorten it on eight shared cores. The longest
# units start first.
SYNTH_PARALLEL ?= 4
SYNTH_FIRST    ?= cfy_path cfy_llrin cfy_lpn cfy_mpu cfy_lmem

SYNTH_TOP = $(SYNTH_DIR)/results/asap7/cfy_top/$(FLOW_VARIANT)
SYNTH_RPT = $(SYNTH_DIR)/reports/asap7/cfy_top/$(FLOW_VARIANT)

# $(call synth_part,NAME) selects a unit, or for cfy_top its own logic with
# every unit as a black box
synth_part = $(if $(filter cfy_top,$(1)),CFY_UNIT= FLOW_VARIANT=$(FLOW_VARIANT)-glue \
  SYNTH_BLACKBOXES='$(SYNTH_UNITS)' SYNTH_CANONICALIZE_TCL=$(abspath syn/unit_ports.tcl),CFY_UNIT=$(1))

# $(call synth_part_dir,NAME,results|reports|logs)
synth_part_dir = $(SYNTH_DIR)/$(2)/asap7/$(1)/$(FLOW_VARIANT)$(if $(filter cfy_top,$(1)),-glue)

# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------

.PHONY: synth synth-unit synth-snapshot synth-id synth-parts synth-assemble synth-timing synth-report

synth-snapshot:
	@$(call flow_snapshot,$(SYNTH_DIR),synth)

# $(call synth_run,DESIGN,UNIT)
synth_run = \
  $(SYNTH_FLOW) CFY_UNIT=$(2) synth && \
  $(call flow_sta,$(SYNTH_FLOW),$(2),synth,$(SYNTH_PATHS)) && \
  $(PYTHON) syn/report.py $(SYNTH_DIR)/reports/asap7/$(1)/$(FLOW_VARIANT)

synth-unit: synth-snapshot
	@[[ -n "$(UNIT)" ]] || { echo "synth-unit: set UNIT=name (for example UNIT=cfy_mpu)" >&2; exit 1; }
	$(call synth_run,$(UNIT),$(UNIT))

# The whole design is synthesized bottom up: every unit alone, then the top's
# own logic, all from one snapshot, then assembled and timed as one netlist.
synth: synth-id
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -j $(SYNTH_PARALLEL) synth-parts; \
	echo "synth: units and top logic in $$(( $$(date +%s) - start )) s"
	@$(MAKE) --no-print-directory synth-timing
	$(PYTHON) syn/report.py --top $(SYNTH_TOP) $(SYNTH_RPT)

# The stamp of the run is a SHA-256 over the RTL copy and the flow setup;
# it stamps the top's own logic and the timed netlist. Each unit has its own
# stamp over the files its hierarchy reads (syn/unit_stamp.py) and the same
# setup, so that an RTL change synthesizes again only the units it touches.
# The commit is recorded beside them, and only when rtl/ and the setup are
# clean and equal to the copy.
synth-id: synth-snapshot
	@mkdir -p $(SYNTH_TOP)/units
	@sum=$$( { (cd $(SYNTH_DIR)/rtl_snapshot && find . -type f -print0 | sort -z | xargs -0 sha256sum); \
	  sha256sum syn/config.mk syn/cfy_top.sdc; echo "$(FLOW_DEFINES)"; } | sha256sum | cut -d ' ' -f 1); \
	commit=dirty; \
	if [[ -z "$$(git status --porcelain -- rtl syn/config.mk syn/cfy_top.sdc 2>&1)" ]] && \
	   diff -rq rtl $(SYNTH_DIR)/rtl_snapshot >/dev/null 2>&1; then \
	  commit=$$(git rev-parse HEAD 2>/dev/null || echo dirty); \
	fi; \
	{ printf 'snapshot %s variant %s\ncommit %s\n' $$sum $(FLOW_VARIANT) $$commit; \
	  $(PYTHON) syn/unit_stamp.py $(SYNTH_DIR)/rtl_snapshot syn/config.mk syn/cfy_top.sdc \
	    "$(FLOW_DEFINES)" "$(FLOW_VARIANT)" -- $(SYNTH_UNITS); } > $(SYNTH_TOP)/snapshot.txt.new || exit 1; \
	mv $(SYNTH_TOP)/snapshot.txt.new $(SYNTH_TOP)/snapshot.txt; \
	echo "synth: $$(head -n 2 $(SYNTH_TOP)/snapshot.txt | paste -s -d ' ')"; \
	echo "synth: units $(SYNTH_UNITS)"

synth-parts: $(addprefix synth-part-,$(filter $(SYNTH_UNITS),$(SYNTH_FIRST)) $(filter-out $(SYNTH_FIRST),$(SYNTH_UNITS)) cfy_top)

# A netlist that carries its unit's stamp of this snapshot is kept
# (SYNTH_REUSE=0 synthesizes again). The stamp is written last, so that a
# stopped run leaves no stamp.
synth-part-%:
	@stamp=$$($(if $(filter cfy_top,$*),head -n 1 $(SYNTH_TOP)/snapshot.txt,sed -n 's/^unit $* //p' $(SYNTH_TOP)/snapshot.txt)); \
	[[ -n "$$stamp" ]] || { echo "synth: no stamp for $* in $(SYNTH_TOP)/snapshot.txt" >&2; exit 1; }; \
	netlist=$(SYNTH_TOP)/units/$*.v; \
	if [[ "$(SYNTH_REUSE)" == 1 && -f $$netlist && "$$(head -n 1 $$netlist)" == "// $$stamp" ]]; then \
	  echo "synth: $* reused, its netlist is of this snapshot"; \
	  exit 0; \
	fi; \
	rm -f $$netlist $(SYNTH_TOP)/units/$*.txt; \
	echo "synth: $* started"; \
	start=$$(date +%s); \
	for goal in clean_synth do-yosys-canonicalize do-yosys; do \
	  $(SYNTH_FLOW) $(call synth_part,$*) $$goal >> $(SYNTH_TOP)/units/$*.log 2>&1 || \
	    { echo "synth: FAIL $* in $$goal (log $(SYNTH_TOP)/units/$*.log)" >&2; exit 1; }; \
	done; \
	$(if $(filter cfy_top,$*),{ echo "// $$stamp"; cat $(call synth_part_dir,$*,results)/cfy_unit_ports.v; } \
	  > $(SYNTH_TOP)/unit_ports.v;) \
	{ echo "$$stamp"; cat $(addprefix $(call synth_part_dir,$*,reports)/,synth_stat.txt synth_check.txt); \
	  grep -h "Elapsed time" $(addprefix $(call synth_part_dir,$*,logs)/,1_1_yosys_canonicalize.log 1_2_yosys.log); } \
	  > $(SYNTH_TOP)/units/$*.txt; \
	{ echo "// $$stamp"; cat $(call synth_part_dir,$*,results)/1_2_yosys.v; } > $$netlist.new; \
	mv $$netlist.new $$netlist; \
	echo "synth: $* done in $$(( $$(date +%s) - start )) s"
	$(if $(filter-out cfy_top,$*),@$(MAKE) --no-print-directory synth-alone-$*)

# A unit netlist is also timed alone, with the port budgets of Section 2 of
# the timing notes, from the flow's copy of that netlist. The report carries
# the unit's stamp in its second line.
synth-alone-%:
	@stamp=$$(sed -n 's/^unit $* //p' $(SYNTH_TOP)/snapshot.txt); \
	alone=$(SYNTH_TOP)/units/$*.alone.rpt; \
	if [[ "$(SYNTH_REUSE)" == 1 && -f $$alone && "$$(sed -n 2p $$alone)" == "stamp $$stamp" ]]; then \
	  echo "synth: $* alone reused, its report is of this snapshot"; \
	  exit 0; \
	fi; \
	rm -f $$alone; \
	tail -n +2 $(SYNTH_TOP)/units/$*.v | cmp -s - $(call synth_part_dir,$*,results)/1_2_yosys.v || \
	  { echo "synth: FAIL $* alone, the flow's netlist is not the unit netlist (SYNTH_REUSE=0)" >&2; exit 1; }; \
	start=$$(date +%s); \
	{ $(SYNTH_FLOW) CFY_UNIT=$* do-1_synth && \
	  $(call flow_sta,$(SYNTH_FLOW),$*,synth,$(SYNTH_PATHS)); } >> $(SYNTH_TOP)/units/$*.log 2>&1 || \
	  { echo "synth: FAIL $* alone timing (log $(SYNTH_TOP)/units/$*.log)" >&2; exit 1; }; \
	rpt=$(call synth_part_dir,$*,reports)/cfy_timing.rpt; \
	{ head -n 1 $$rpt; echo "stamp $$stamp"; tail -n +2 $$rpt; } > $$alone.new; \
	mv $$alone.new $$alone; \
	echo "synth: $* alone timed in $$(( $$(date +%s) - start )) s"

# Hierarchical netlist of cfy_top: its own logic, then one module per unit.
# Yosys writes the parameters that slang gives a black box on its instance,
# and the OpenSTA reader takes no parameters, so they are dropped.
synth-assemble:
	@{ awk '/^  [A-Za-z_][A-Za-z0-9_]* #\($$/ { module = $$1; skip = 1; next } \
	        skip && /^  \) / { sub(/^  \)/, "  " module); skip = 0 } \
	        !skip' $(SYNTH_TOP)/units/cfy_top.v; \
	   for unit in $(SYNTH_UNITS); do cat $(SYNTH_TOP)/units/$$unit.v; done; } > $(SYNTH_TOP)/1_2_yosys.v
	@echo "synth: assembled $(SYNTH_TOP)/1_2_yosys.v"

# OpenSTA of the flow, on the netlist before placement, both corners
synth-timing: synth-assemble
	@rm -f $(SYNTH_RPT)/cfy_timing.rpt
	@/usr/bin/time -f "synth: timing in %e s, peak %M KB" env \
	  $(SYNTH_FLOW) CFY_UNIT= run RUN_SCRIPT=$(abspath syn/top_timing.tcl) RUN_LOG_NAME_STEM=cfy_timing \
	    OPENROAD_EXE='$$(OPENSTA_EXE)' CFY_PATHS=$(SYNTH_PATHS) >/dev/null

# Summary of the last bottom-up run, without running anything
synth-report:
	$(PYTHON) syn/report.py --top $(SYNTH_TOP) $(SYNTH_RPT)
