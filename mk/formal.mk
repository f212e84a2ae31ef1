# ============================================================================
# formal.mk : SymbiYosys proofs under dv/formal
# ============================================================================

SBY ?= sby

FORMAL_DIR     := $(BUILD)/formal
FORMAL_EXPECT  := dv/formal/lpn dv/formal/ptr dv/formal/jobq
FORMAL_SBY      = $(sort $(wildcard dv/formal/*/*.sby))

# ----------------------------------------------------------------------------
# Proof runner
# ----------------------------------------------------------------------------

# Each task of each .sby runs on its own in build/formal/<name>[_<task>], one
# at a time to stay on one core, from the folder of the .sby because the
# [files] paths are relative to it. The mode and depth printed are those of the
# configuration after task selection. An abc pdr proof has no depth, and the
# depth of a smtbmc proof is its induction length. Any failure, error, time-out
# or missing file fails the target after every proof has run.
define FORMAL_RUN
fail=0
command -v $(SBY) >/dev/null || { echo "formal: FAIL $(SBY) not found" >&2; exit 1; }
for dir in $(FORMAL_EXPECT); do
  ls $$dir/*.sby >/dev/null 2>&1 || { echo "formal: FAIL $$dir has no .sby file"; fail=1; }
done
mkdir -p $(FORMAL_DIR)
for sby in $(FORMAL_SBY); do
  name=$$(basename $$sby .sby)
  tasks=$$($(SBY) --dumptasks $$sby) || { echo "formal: FAIL $$sby unreadable"; fail=1; continue; }
  [[ -n "$$tasks" ]] || tasks=-
  for task in $$tasks; do
    if [[ $$task == - ]]; then id=$$name; arg=; else id=$${name}_$$task; arg=$$task; fi
    cfg=$$($(SBY) --dumpcfg $$sby $$arg) || cfg=
    mode=$$(awk '$$1 == "mode" { print $$2; exit }' <<<"$$cfg")
    depth=$$(awk '$$1 == "depth" { print $$2; exit }' <<<"$$cfg")
    engine=$$(awk '/^\[engines\]/ { e = 1; next } /^\[/ { e = 0 } e && NF { print $$1, $$2; exit }' <<<"$$cfg")
    if [[ $$mode == prove && $$engine == "abc pdr" ]]; then depth=unbounded;
    else depth="depth $${depth:-20}"; fi
    log=$(FORMAL_DIR)/$$id.log
    status=FAIL
    if (cd $$(dirname $$sby) && $(SBY) -f -d $(CURDIR)/$(FORMAL_DIR)/$$id $$(basename $$sby) $$arg) \
         >$$log 2>&1 && \
       [[ "$$(awk '{ print $$1; exit }' $(FORMAL_DIR)/$$id/status 2>/dev/null)" == PASS ]]; then
      status=PASS
    fi
    printf 'formal: %-4s %-24s %-6s %-10s %s\n' $$status $$id "$${mode:-?}" "$$depth" "($$engine)"
    [[ $$status == PASS ]] || { tail -n 15 $$log; fail=1; }
  done
done
[[ $$fail == 0 ]]
endef
export FORMAL_RUN

# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------

.PHONY: formal

formal:
	@bash -eu -o pipefail -c "$$FORMAL_RUN"
