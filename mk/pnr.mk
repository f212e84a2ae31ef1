# ============================================================================
# pnr.mk : ASAP7 layout and routed timing by unit
# ============================================================================

PNR_DIR   ?= $(BUILD)/pnr
PNR_CORES ?= 2
PNR_PATHS ?= 3

# Units laid out whole, smallest first. Units past 40,000 cells are laid out
# at the reduced size, for example make pnr PNR_UNITS=cfy_mpu REDUCED=1.
PNR_UNITS ?= cfy_seq cfy_regs cfy_pcms cfy_crc cfy_mask

# Units whose routed netlist also gets the gate-level reset check
GATE_UNITS ?= cfy_seq cfy_regs cfy_pcms cfy_crc cfy_mask cfy_enc

# Same flow invocation and timing script as synthesis (mk/synth.mk)
PNR_FLOW = $(call cfy_flow,$(PNR_DIR),$(PNR_CORES))

# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------

.PHONY: pnr pnr-snapshot pnr-report pnr-time pnr-gate pnr-gate-top

pnr-snapshot:
	@$(call flow_snapshot,$(PNR_DIR),pnr)

# $(call pnr_report,UNIT), $(call pnr_time,UNIT) and $(call pnr_gate,UNIT)
pnr_report = $(PYTHON) syn/report.py --pnr $(PNR_DIR)/reports/asap7/$(1)/$(FLOW_VARIANT) $(PNR_DIR)/logs/asap7/$(1)/$(FLOW_VARIANT)
pnr_time = $(call flow_sta,$(PNR_FLOW),$(1),pnr,$(PNR_PATHS)) && $(call pnr_report,$(1))
pnr_gate = $(PYTHON) dv/gate/reset_check.py $(PNR_DIR)/results/asap7/$(1)/$(FLOW_VARIANT)/6_final.v \
  --top $(1) --work $(PNR_DIR)/gate/$(1)$(if $(filter-out base,$(FLOW_VARIANT)),-$(FLOW_VARIANT)) --models $(PNR_MODELS)

PNR_MODELS := $(PNR_DIR)/gate/asap7_macro_models.v

$(PNR_MODELS): syn/gen_macro_stubs.py
	@mkdir -p $(@D)
	$(PYTHON) syn/gen_macro_stubs.py --models $@ $(ASAP7_MACROS)

# A unit that fails does not stop the next one. The target fails at the end.
pnr: pnr-snapshot $(PNR_MODELS)
	@fail=; \
	for unit in $(PNR_UNITS); do \
	  echo "pnr: $$unit"; \
	  rm -f $(PNR_DIR)/reports/asap7/$$unit/$(FLOW_VARIANT)/cfy_pnr.rpt; \
	  { $(PNR_FLOW) CFY_UNIT=$$unit finish && \
	    $(call pnr_time,$$unit) && \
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

# Routed timing and summary of units already laid out, after a change of the
# SDC or of the timing script
pnr-time:
	@fail=; \
	for unit in $(PNR_UNITS); do \
	  { $(call pnr_time,$$unit); } || fail+=" $$unit"; \
	done; \
	[[ -z "$$fail" ]] || { echo "pnr-time: FAIL$$fail" >&2; exit 2; }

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
