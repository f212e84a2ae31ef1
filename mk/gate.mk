# ============================================================================
# gate.mk : gate-level checks of a synthesized netlist
# ============================================================================

GATE_DIR    ?= $(BUILD)/gate
GATE_TOP    ?= cfy_top
NETLIST     ?=
GATE_MODELS := $(GATE_DIR)/asap7_macro_models.v

.PHONY: gate-reset gate-check-netlist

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
