# ============================================================================
# Makefile : Comfrey-SCL checks, tests and flows
# ============================================================================

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help
MAKEFLAGS += --no-builtin-rules

BUILD := build
INFRA := $(BUILD)/infra
export TMPDIR := /tmp

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3

TOP := cfy_top
TOP_F := rtl/cfy_top.f
COMMON_F := rtl/common.f
WAIVERS := syn/lint_waivers.vlt
# Extra waivers for a module linted as the top
WAIVERS_ALONE := syn/lint_waivers_alone.vlt

# Extra defines for lint and elaboration (CFY_DEFINES=CFY_REDUCED checks the
# reduced configuration).
CFY_DEFINES ?=

# Lint flags. Assertions are on so that their code is linted too.
VLT_LINT = $(VERILATOR) --lint-only -Wall --quiet +define+CFY_ASSERT_ON $(addprefix +define+,$(CFY_DEFINES)) $(WAIVERS)
# slang: defaults + -Wextra, warnings are errors. Not used: -Wuseless-cast
# (parameterised code has casts that are no-ops for some parameter values).
SLANG_LINT = $(SLANG) -q -Wextra -Wno-useless-cast -Werror -DCFY_ASSERT_ON $(addprefix -D,$(CFY_DEFINES))

# Yosys elaboration checks: $(call yosys_elab,LOG,TOP,READ_SLANG_ARGS).
# Latches fail the select; check -assert fails on combinational loops (an
# incomplete always_comb also lands here), undriven and multiply driven nets.
YOSYS_CHECKS = proc; select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr; flatten; opt_clean; check -assert; stat
yosys_elab = $(YOSYS) -q -l $(1) -p "read_slang -DSYNTHESIS $(addprefix -D,$(CFY_DEFINES)) $(3) --top $(2); hierarchy -check -top $(2); $(YOSYS_CHECKS)" \
  >/dev/null || { tail -n 30 $(1); false; }

# Common cells, each linted and elaborated as top with default parameters,
# then the extra parameter sets below (cell:P=V,P=V).
COMMON_CELLS := cfy_rst_sync cfy_fifo cfy_skid cfy_rr_arb cfy_ram_1p cfy_ram_1r1w cfy_lane_ram
COMMON_VARIANTS := $(COMMON_CELLS) \
  cfy_rst_sync:STAGES=3 \
  cfy_fifo:WIDTH=1,DEPTH=2 cfy_fifo:WIDTH=70,DEPTH=16,CHECK_PUSH_HS=0 \
  cfy_skid:WIDTH=1 \
  cfy_rr_arb:N=1 cfy_rr_arb:N=2 cfy_rr_arb:N=5 \
  cfy_ram_1p:WIDTH=1,DEPTH=2 cfy_ram_1p:WIDTH=96,DEPTH=100 \
  cfy_ram_1r1w:WIDTH=7,DEPTH=3,RDW_ALLOWED=0 \
  cfy_lane_ram:NREAD=1,REG_READ=1 cfy_lane_ram:WIDTH=3,DEPTH=5,NREAD=8
# RAM shapes checked with CFY_ASAP7_MACROS against stubs made from the ASAP7 LEFs.
# Arrays of up to 4,096 bits stay in flops, so each wrapper is checked on
# both sides of that limit.
MACRO_VARIANTS := cfy_ram_1p cfy_ram_1p:WIDTH=100,DEPTH=300 cfy_ram_1p:WIDTH=39,DEPTH=4096 \
  cfy_ram_1p:WIDTH=512,DEPTH=64 cfy_ram_1p:WIDTH=64,DEPTH=128 \
  cfy_ram_1p:WIDTH=32,DEPTH=128 cfy_ram_1p:WIDTH=21,DEPTH=200 cfy_ram_1p:WIDTH=1,DEPTH=2 \
  cfy_ram_1r1w cfy_ram_1r1w:WIDTH=46,DEPTH=96 cfy_ram_1r1w:WIDTH=128,DEPTH=256 \
  cfy_ram_1r1w:WIDTH=65,DEPTH=64 cfy_ram_1r1w:WIDTH=128,DEPTH=8,RDW_ALLOWED=0 \
  cfy_ram_1r1w:WIDTH=130,DEPTH=96,RDW_ALLOWED=0
ASAP7_MACROS := fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 fakeram7_64x21 \
  fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 fakeram7_128x64 fakeram7_2048x39 \
  fakeregfile_64x64 fakeregfile_128x64 fakeregfile_32x46
MACRO_STUBS := $(INFRA)/asap7_macro_stubs.sv

# Shell snippet: split $$v (cell[:P=V,...]) into $$top, $$vg (Verilator -G), $$sg (slang/yosys -G).
SPLIT_VARIANT = top=$${v%%:*}; ps=; [[ $$v == *:* ]] && ps=$${v\#*:}; vg=; sg=; \
  for kv in $${ps//,/ }; do vg+=" -G$$kv"; sg+=" -G $$kv"; done

.PHONY: help lint lint-top lint-common elab elab-top elab-common test clean \
  coverage formal mutants synth pnr

help:
	@echo "make lint         Verilator -Wall + slang on $(TOP_F) (top $(TOP)), then lint-common"
	@echo "make lint-common  the same on each common cell of $(COMMON_F)"
	@echo "make test         dv/run_tests.py over dv/tests.txt (TEST_ARGS='-j 2 NAME...')"
	@echo "make elab         Yosys read_slang elaboration checks of $(TOP), then elab-common"
	@echo "make elab-common  the same on each common cell"
	@echo "make clean        remove $(BUILD)/"
	@echo "make formal       SymbiYosys proofs in dv/formal/*/*.sby"
	@echo "make synth        full-design synthesis and timing (mk/synth.mk)"
	@echo "make mutants      mutation table in dv/mutants/mutants.tsv"
	@echo "make coverage     the suite with line and branch counts, then coverage-report"
	@echo "make coverage-report  RTL coverage and cover points of the last test run"
	@echo "make pnr          layouts of the units (mk/pnr.mk)"
	@echo "make gate-core     decode-core bench with unit netlists (NETLIST_UNITS=..., mk/gate.mk)"
	@echo "make gate-top      reduced top-level harness with unit netlists (REDUCED=1 NETLIST_UNITS=..., mk/gate.mk)"
	@echo "make gate-path     path and CRC bench with unit netlists (mk/gate.mk)"

lint: lint-top lint-common

lint-top:
	$(VLT_LINT) -f $(TOP_F) --top-module $(TOP)
	$(SLANG_LINT) -f $(TOP_F) --top $(TOP)
	@echo "lint-top: OK"

lint-common: $(MACRO_STUBS)
	@fail=0; \
	for v in $(COMMON_VARIANTS); do $(SPLIT_VARIANT); \
	  $(VLT_LINT) $(WAIVERS_ALONE) -f $(COMMON_F) --top-module $$top $$vg || { echo "lint-common: FAIL verilator $$v"; fail=1; }; \
	  $(SLANG_LINT) -f $(COMMON_F) --top $$top $$sg || { echo "lint-common: FAIL slang $$v"; fail=1; }; \
	done; \
	for v in $(MACRO_VARIANTS); do $(SPLIT_VARIANT); \
	  $(VLT_LINT) $(WAIVERS_ALONE) +define+CFY_ASAP7_MACROS -f $(COMMON_F) $(MACRO_STUBS) --top-module $$top $$vg \
	    || { echo "lint-common: FAIL verilator CFY_ASAP7_MACROS $$v"; fail=1; }; \
	  $(SLANG_LINT) -DCFY_ASAP7_MACROS -f $(COMMON_F) $(MACRO_STUBS) --top $$top $$sg \
	    || { echo "lint-common: FAIL slang CFY_ASAP7_MACROS $$v"; fail=1; }; \
	done; \
	[[ $$fail == 0 ]] && echo "lint-common: OK"

elab: elab-top elab-common

elab-top:
	@mkdir -p $(INFRA)/elab
	$(call yosys_elab,$(INFRA)/elab/$(TOP).log,$(TOP),-f $(TOP_F))
	@echo "elab-top: OK (log $(INFRA)/elab/$(TOP).log)"

elab-common: $(MACRO_STUBS)
	@mkdir -p $(INFRA)/elab; fail=0; \
	for v in $(COMMON_VARIANTS); do $(SPLIT_VARIANT); log=$(INFRA)/elab/$${v//[:,=]/_}.log; \
	  $(call yosys_elab,$$log,$$top,-f $(COMMON_F) $$sg) || { echo "elab-common: FAIL $$v"; fail=1; }; \
	done; \
	for v in $(MACRO_VARIANTS); do $(SPLIT_VARIANT); log=$(INFRA)/elab/macros_$${v//[:,=]/_}.log; \
	  $(call yosys_elab,$$log,$$top,-DCFY_ASAP7_MACROS -f $(COMMON_F) $(MACRO_STUBS) $$sg) \
	    || { echo "elab-common: FAIL CFY_ASAP7_MACROS $$v"; fail=1; }; \
	done; \
	[[ $$fail == 0 ]] && echo "elab-common: OK"

$(MACRO_STUBS): syn/gen_macro_stubs.py
	@mkdir -p $(@D)
	$(PYTHON) syn/gen_macro_stubs.py $@ $(ASAP7_MACROS)

# Models are built with line and branch counts, which make coverage-report
# reads, so CI builds the top level once. COVERAGE=0 builds them without,
# for quick local runs, and leaves no counts, so the report then fails.
COVERAGE ?= 1
test:
	$(PYTHON) dv/run_tests.py $(if $(filter 1,$(COVERAGE)),--coverage $(COVERAGE_DATA)) $(TEST_ARGS)

clean:
	rm -rf $(BUILD)

-include $(sort $(wildcard mk/*.mk))
