# ============================================================================
# gate.mk : gate-level checks of a synthesized netlist
# ============================================================================

GATE_DIR    ?= $(BUILD)/gate
GATE_TOP    ?= cfy_top
NETLIST     ?=
GATE_MODELS := $(GATE_DIR)/asap7_macro_models.v

.PHONY: gate-reset gate-check-netlist gate-flat gate-decode gate-local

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
# the UDP tables of the cell models. A cell with no function would be left
# with undriven outputs, so check -assert fails the run in that case. The
# output is only replaced when it changes, so that a rerun on the same
# netlist does not rebuild the model.
GATE_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
GATE_LIBS    = $(addprefix $(GATE_LIB_DIR)/asap7sc7p5t_, \
                 AO_RVT_TT_nldm_211120.lib.gz INVBUF_RVT_TT_nldm_220122.lib.gz \
                 OA_RVT_TT_nldm_211120.lib.gz SIMPLE_RVT_TT_nldm_211120.lib.gz \
                 SEQ_RVT_TT_nldm_220123.lib)
GATE_FLAT    = $(GATE_DIR)/flat/$(GATE_TOP).v

gate-flat: gate-check-netlist $(GATE_MODELS)
	@mkdir -p $(GATE_DIR)/flat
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
# Both checks of one netlist
# ----------------------------------------------------------------------------

gate-local:
	$(MAKE) --no-print-directory gate-reset
	$(MAKE) --no-print-directory gate-decode
