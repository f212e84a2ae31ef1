# ============================================================================
# gate.mk : gate-level checks of a synthesized netlist
# ============================================================================

GATE_DIR    ?= $(BUILD)/gate
GATE_TOP    ?= cfy_top
NETLIST     ?=
GATE_MODELS := $(GATE_DIR)/asap7_macro_models.v

.PHONY: gate-reset gate-check-netlist gate-flat gate-decode gate-local gate-units gate-core gate-path \
        gate-top

gate-check-netlist:
	@[[ -n "$(NETLIST)" ]] || { echo "gate: set NETLIST=path of the synthesized netlist" >&2; exit 1; }
	@[[ -f "$(NETLIST)" ]] || { echo "gate: FAIL $(NETLIST) not found" >&2; exit 1; }

$(GATE_MODELS): syn/gen_macro_stubs.py
	@mkdir -p $(@D)
	$(PYTHON) syn/gen_macro_stubs.py --models $@ $(ASAP7_MACROS)

# ----------------------------------------------------------------------------
# Reset from X in Icarus
# ----------------------------------------------------------------------------

gate-reset: gate-check-netlist $(GATE_MODELS)
	/usr/bin/time -f "gate-reset: %e s, %M KB" \
	  $(PYTHON) dv/gate/reset_check.py $(NETLIST) --top $(GATE_TOP) \
	  --work $(GATE_DIR)/reset/$(GATE_TOP) --models $(GATE_MODELS)

# ----------------------------------------------------------------------------
# Flattened netlist for Verilator
# ----------------------------------------------------------------------------

# Cells become logic from their TT liberty views, as Verilator does not take
# the UDP tables of the cell models. dv/gate/cell_check.py first compares
# that logic with the Verilog models for every cell the netlist uses. A cell
# with no function would be left with undriven outputs, so check -assert
# fails the run in that case. The output is only replaced when it changes,
# so that a rerun on the same netlist does not rebuild the model.
GATE_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
GATE_LIBS    = $(addprefix $(GATE_LIB_DIR)/asap7sc7p5t_, \
                 AO_RVT_TT_nldm_211120.lib.gz INVBUF_RVT_TT_nldm_220122.lib.gz \
                 OA_RVT_TT_nldm_211120.lib.gz SIMPLE_RVT_TT_nldm_211120.lib.gz \
                 SEQ_RVT_TT_nldm_220123.lib)
GATE_FLAT    = $(GATE_DIR)/flat/$(GATE_TOP).v

gate-flat: gate-check-netlist $(GATE_MODELS)
	@mkdir -p $(GATE_DIR)/flat
	$(PYTHON) dv/gate/cell_check.py $(NETLIST) --libs $(GATE_LIBS) --work $(GATE_DIR)/flat/cells
	/usr/bin/time -f "gate-flat: %e s, %M KB" \
	  $(YOSYS) -q -l $(GATE_DIR)/flat/yosys.log -p \
	  "$(foreach lib,$(GATE_LIBS),read_liberty -ignore_miss_func $(lib);) \
	   read_verilog -lib $(GATE_MODELS); read_verilog $(NETLIST); \
	   hierarchy -check -top $(GATE_TOP); flatten -noscopeinfo; opt_clean -purge; \
	   check -assert; stat; write_verilog -noattr $(GATE_FLAT).new" >/dev/null \
	  || { tail -n 30 $(GATE_DIR)/flat/yosys.log; false; }
	@cmp -s $(GATE_FLAT).new $(GATE_FLAT) && rm $(GATE_FLAT).new || mv $(GATE_FLAT).new $(GATE_FLAT)

# ----------------------------------------------------------------------------
# Decode through the harness
# ----------------------------------------------------------------------------

GATE_TEST   ?= gate_decode
GATE_CFLAGS ?= $(if $(filter 1,$(REDUCED)),-DCFY_REDUCED)
GATE_JOBS   ?= 2
GATE_TB = $(MAKE) --no-print-directory -f dv/tb/tb.mk TB_GATE_BUILD=$(GATE_DIR)/tb TB_JOBS=$(GATE_JOBS) \
  TB_GATE_SOURCES="$(GATE_FLAT) $(GATE_MODELS)" TB_GATE_CFLAGS="$(GATE_CFLAGS)"

gate-decode: gate-flat
	/usr/bin/time -f "gate-decode: build %e s, %M KB" $(GATE_TB) tb-gate-build
	/usr/bin/time -f "gate-decode: run %e s, %M KB" $(GATE_TB) tb-gate-$(GATE_TEST)

# ----------------------------------------------------------------------------
# Unit netlists in the unit benches
# ----------------------------------------------------------------------------

# make gate-core NETLIST_UNITS="cfy_crc cfy_mask" runs the decode-core
# integration bench (dv/unit/core/core_int.mk) with those units taken from
# their netlists and every other unit from rtl/. make gate-path does the same
# with the path and CRC bench (dv/unit/ptr/ptr.mk). The netlists come from
# make synth-unit UNIT=name SYNTH_DIR=$(GATE_SYNTH_DIR), or from a layout with
# GATE_SYNTH_DIR=$(PNR_DIR) and GATE_STAGE=6_final. Cells become logic from
# their TT liberty views, as in gate-flat.
NETLIST_UNITS  ?= cfy_crc cfy_mask
GATE_SYNTH_DIR ?= $(BUILD)/synth_gate
GATE_STAGE     ?= 1_2_yosys
GATE_SEED      ?= 1
GATE_COUNT     ?= 60
GATE_UNIT_DIR   = $(GATE_DIR)/units/$(FLOW_VARIANT)-$(GATE_STAGE)
GATE_UNIT_NET   = $(foreach unit,$(NETLIST_UNITS),$(GATE_SYNTH_DIR)/results/asap7/$(unit)/$(FLOW_VARIANT)/$(GATE_STAGE).v)
GATE_UNIT_FLAT  = $(foreach unit,$(NETLIST_UNITS),$(GATE_UNIT_DIR)/$(unit).v)
gate_space     := $() $()

# cfy_seq stays RTL in the core bench, which reads its cycle counter by name.
# The core bench draws N up to 1,024 and L up to 8, so it runs at full size.
# It is built here without its fast nodes (CORE_INT_FAST) and then holds no
# cfy_node.
GATE_CORE_UNITS = cfy_crc cfy_lmem cfy_lpn cfy_mask cfy_mpu cfy_path
GATE_PATH_UNITS = cfy_crc cfy_path

# Width and pin warnings stay on, so that a netlist port that does not match
# its connection in the bench fails the build.
GATE_VFLAGS = --cc --exe --build -j $(GATE_JOBS) --assert --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style -Wwarn-WIDTHEXPAND -Wwarn-WIDTHTRUNC -Wwarn-PINMISSING \
  -Wwarn-PINCONNECTEMPTY -DCFY_ASSERT_ON $(FLOW_DEFINES) -Irtl/include
gate_warnings = ! grep -E "^%Warning-(WIDTH|PIN)" $(1) || { echo "gate: FAIL port warnings in $(1)" >&2; exit 1; }

# $(call gate_rtl,FILES) drops the RTL of the netlist units from FILES
gate_rtl = $(filter-out $(addprefix %/,$(addsuffix .sv,$(NETLIST_UNITS))),$(1))

# A netlist is only used on the RTL it was synthesized from, so that the
# units around it match its ports and package. The liberty logic of every
# cell used is first checked against the ASAP7 Verilog models.
gate-units: $(GATE_MODELS)
	@[[ -n "$(strip $(NETLIST_UNITS))" ]] || { echo "gate: set NETLIST_UNITS" >&2; exit 1; }
	@mkdir -p $(GATE_UNIT_DIR)
	@for netlist in $(GATE_UNIT_NET); do \
	  [[ -f $$netlist ]] || { echo "gate: FAIL $$netlist not found (make synth-unit SYNTH_DIR=$(GATE_SYNTH_DIR))" >&2; exit 1; }; \
	done
	@changed=$$(diff -rq rtl $(GATE_SYNTH_DIR)/rtl_snapshot 2>&1); \
	  [[ -z "$$changed" ]] || { echo "$$changed" >&2; echo "gate: FAIL the netlists are not of the RTL in rtl/" >&2; exit 1; }
	$(PYTHON) dv/gate/cell_check.py $(GATE_UNIT_NET) --libs $(GATE_LIBS) --work $(GATE_UNIT_DIR)/cells
	@for unit in $(NETLIST_UNITS); do \
	  netlist=$(GATE_SYNTH_DIR)/results/asap7/$$unit/$(FLOW_VARIANT)/$(GATE_STAGE).v; \
	  flat=$(GATE_UNIT_DIR)/$$unit.v; \
	  echo "gate: $$unit from $$netlist"; \
	  $(YOSYS) -q -l $(GATE_UNIT_DIR)/$$unit.log -p \
	    "$(foreach lib,$(GATE_LIBS),read_liberty -ignore_miss_func $(lib);) \
	     read_verilog -lib $(GATE_MODELS); read_verilog $$netlist; \
	     hierarchy -check -top $$unit; flatten -noscopeinfo; opt_clean -purge; \
	     check -assert; stat; write_verilog -noattr $$flat.new" >/dev/null \
	    || { tail -n 30 $(GATE_UNIT_DIR)/$$unit.log; exit 1; }; \
	  grep -q "^module $$unit(" $$flat.new || { echo "gate: FAIL module $$unit not in $$flat.new" >&2; exit 1; }; \
	  cmp -s $$flat.new $$flat && rm $$flat.new || mv $$flat.new $$flat; \
	done

# $(call gate_units_in,BENCH,ALLOWED)
gate_units_in = for unit in $(NETLIST_UNITS); do \
    [[ " $(2) " == *" $$unit "* ]] || { echo "$(1): FAIL $$unit has no place in this bench ($(2))" >&2; exit 1; }; \
  done

GATE_CORE_DIR = $(GATE_DIR)/core/$(subst $(gate_space),-,$(sort $(NETLIST_UNITS)))-$(GATE_STAGE)
GATE_CORE_RTL = $(call gate_rtl,rtl/pkg/cfy_pkg.sv $(wildcard rtl/common/*.sv) $(wildcard rtl/core/*.sv)) \
                dv/unit/core/core_int_top.sv

gate-core:
	@$(call gate_units_in,gate-core,$(GATE_CORE_UNITS))
	@[[ "$(REDUCED)" != 1 ]] || { echo "gate-core: FAIL the core bench runs at full size only" >&2; exit 1; }
	@$(MAKE) --no-print-directory gate-units
	@mkdir -p $(GATE_CORE_DIR)
	/usr/bin/time -f "gate-core: build %e s, %M KB" \
	  $(VERILATOR) $(GATE_VFLAGS) --top-module core_int_top -Mdir $(GATE_CORE_DIR) -CFLAGS "-O1 -std=c++17" \
	  $(GATE_CORE_RTL) $(GATE_UNIT_FLAT) $(GATE_MODELS) dv/unit/core/core_int_tb.cpp >$(GATE_CORE_DIR)/build.log 2>&1 \
	  || { tail -n 30 $(GATE_CORE_DIR)/build.log; exit 1; }
	@$(call gate_warnings,$(GATE_CORE_DIR)/build.log)
	/usr/bin/time -f "gate-core: run %e s, %M KB" \
	  $(GATE_CORE_DIR)/Vcore_int_top --seed=$(GATE_SEED) --count=$(GATE_COUNT) \
	  +verilator+rand+reset+2 +verilator+seed+$(GATE_SEED)

GATE_PATH_DIR = $(GATE_DIR)/path/$(FLOW_VARIANT)-$(subst $(gate_space),-,$(sort $(NETLIST_UNITS)))-$(GATE_STAGE)
GATE_PATH_RTL = $(call gate_rtl,rtl/pkg/cfy_pkg.sv rtl/common/cfy_fifo.sv rtl/common/cfy_ram_1r1w.sv \
                  rtl/core/cfy_ptr.sv rtl/core/cfy_psum.sv rtl/core/cfy_trace.sv rtl/core/cfy_path.sv \
                  rtl/core/cfy_crc.sv) dv/unit/ptr/path_tb_top.sv

gate-path:
	@$(call gate_units_in,gate-path,$(GATE_PATH_UNITS))
	@$(MAKE) --no-print-directory gate-units
	@mkdir -p $(GATE_PATH_DIR)
	/usr/bin/time -f "gate-path: build %e s, %M KB" \
	  $(VERILATOR) $(GATE_VFLAGS) --top-module path_tb_top -Mdir $(GATE_PATH_DIR) \
	  -CFLAGS "-O1 -std=c++17 $(GATE_CFLAGS)" \
	  $(GATE_PATH_RTL) $(GATE_UNIT_FLAT) $(GATE_MODELS) dv/unit/ptr/path_tb.cpp >$(GATE_PATH_DIR)/build.log 2>&1 \
	  || { tail -n 30 $(GATE_PATH_DIR)/build.log; exit 1; }
	@$(call gate_warnings,$(GATE_PATH_DIR)/build.log)
	/usr/bin/time -f "gate-path: run %e s, %M KB" $(GATE_PATH_DIR)/Vpath_tb_top +seed=$(GATE_SEED)

# ----------------------------------------------------------------------------
# Unit netlists in the reduced top
# ----------------------------------------------------------------------------

# make gate-top REDUCED=1 NETLIST_UNITS="cfy_crc cfy_enc" builds the top-level
# harness around the reduced cfy_top with those units taken from their
# reduced netlists and every other module from the RTL, then runs
# GATE_TOP_TESTS at GATE_SEED. With NETLIST_UNITS empty it builds the RTL
# alone, as the reference for the same tests and seeds. cfy_top itself stays
# RTL, so that the package parameters of dv/tb/tb_public.vlt stay readable.
GATE_TOP_UNITS = cfy_regs cfy_jobq cfy_llrin cfy_pcms cfy_seq cfy_lmem cfy_mpu cfy_mask cfy_lpn \
                 cfy_path cfy_crc cfy_node cfy_enc
GATE_TOP_TESTS ?= gate_top
GATE_TOP_NAME   = $(or $(subst $(gate_space),-,$(sort $(NETLIST_UNITS))),rtl)
GATE_TOP_DIR    = $(GATE_DIR)/top/$(FLOW_VARIANT)-$(GATE_TOP_NAME)-$(GATE_STAGE)
GATE_TOP_RTL    = $(call gate_rtl,$(shell sed -n 's/^\(rtl\/[^ ]*\.sv\)$$/\1/p' rtl/cfy_top.f))

# tb.mk drops the words that start with - or + from its prerequisites, so
# the Verilator options can travel with the sources.
GATE_TOP_VFLAGS = --assert +define+CFY_ASSERT_ON +define+CFY_REDUCED +incdir+rtl/include \
  -Wwarn-WIDTHEXPAND -Wwarn-WIDTHTRUNC -Wwarn-PINMISSING -Wwarn-PINCONNECTEMPTY
GATE_TOP_TB = $(MAKE) --no-print-directory -f dv/tb/tb.mk TB_REDUCED=1 TB_GATE_BUILD=$(GATE_TOP_DIR) \
  TB_JOBS=$(GATE_JOBS) TB_SEED=$(GATE_SEED) \
  TB_GATE_SOURCES="$(GATE_TOP_VFLAGS) dv/tb/tb_public.vlt $(GATE_TOP_RTL) $(GATE_UNIT_FLAT) $(GATE_MODELS)"

# A rerun finds the model up to date and writes a new log, so the model of a
# build with port warnings is removed to make the rerun build it again.
gate-top: $(GATE_MODELS)
	@$(call gate_units_in,gate-top,$(GATE_TOP_UNITS))
	@[[ "$(REDUCED)" == 1 ]] || { echo "gate-top: FAIL the top-level netlist runs are of the reduced top (REDUCED=1)" >&2; exit 1; }
	@[[ -z "$(strip $(NETLIST_UNITS))" ]] || $(MAKE) --no-print-directory gate-units
	@mkdir -p $(GATE_TOP_DIR)
	@echo "gate-top: netlists $(or $(strip $(NETLIST_UNITS)),none), build in $(GATE_TOP_DIR)"
	/usr/bin/time -f "gate-top: build %e s, %M KB" $(GATE_TOP_TB) tb-gate-build >$(GATE_TOP_DIR)/build.log 2>&1 \
	  || { tail -n 30 $(GATE_TOP_DIR)/build.log; exit 1; }
	@tail -n 1 $(GATE_TOP_DIR)/build.log
	@if grep -E "^%Warning-(WIDTH|PIN)" $(GATE_TOP_DIR)/build.log; then \
	  rm -f $(GATE_TOP_DIR)/top/Vtb; echo "gate: FAIL port warnings in $(GATE_TOP_DIR)/build.log" >&2; exit 1; \
	fi
	@for test in $(GATE_TOP_TESTS); do \
	  /usr/bin/time -f "gate-top: $$test seed $(GATE_SEED) run %e s, %M KB" $(GATE_TOP_TB) tb-gate-$$test \
	    2>&1 | tee $(GATE_TOP_DIR)/$$test-$(GATE_SEED).log \
	    || { echo "gate-top: FAIL $$test seed $(GATE_SEED)" >&2; exit 1; }; \
	done

# ----------------------------------------------------------------------------
# Both checks of one netlist
# ----------------------------------------------------------------------------

gate-local:
	$(MAKE) --no-print-directory gate-reset
	$(MAKE) --no-print-directory gate-decode
