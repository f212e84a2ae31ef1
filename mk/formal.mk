# ============================================================================
# formal.mk : SymbiYosys proofs under dv/formal
# ============================================================================

SBY            ?= sby
FORMAL_JOBS    ?= 3
FORMAL_TIMEOUT ?= 3600

FORMAL_DIR     := $(BUILD)/formal
FORMAL_EXPECT  := dv/formal/lpn dv/formal/ptr dv/formal/jobq

# The equivalence proofs of mutants (dv/formal/mut_*) run with make mutants
FORMAL_SBY      = $(foreach dir,$(FORMAL_EXPECT),$(sort $(wildcard $(dir)/*.sby))) \
                  $(filter-out $(addsuffix /%,$(FORMAL_EXPECT)) dv/formal/mut_%,$(sort $(wildcard dv/formal/*/*.sby)))

# Longest tasks first, by their last measured time, then every other task
FORMAL_FIRST   ?= cfy_lpn_fv_bmc cfy_jobq_done_fv_prove cfy_jobq_res_fv_order \
                  cfy_jobq_res_fv_summary cfy_lpn_fv_cover

# ----------------------------------------------------------------------------
# One task
# ----------------------------------------------------------------------------

# Runs from the folder of the .sby, because its [files] paths are relative to
# it. A proof past the time limit is killed and fails.
define FORMAL_TASK
sby=$$1 task=$$2
name=$$(basename $$sby .sby)
if [[ $$task == - ]]; then id=$$name; arg=; else id=$${name}_$$task; arg=$$task; fi
log=$(FORMAL_DIR)/$$id.log
start=$$(date +%s)
status=FAIL
if (cd $$(dirname $$sby) && exec timeout -k 10 $(FORMAL_TIMEOUT) \
      $(SBY) -f -d $(CURDIR)/$(FORMAL_DIR)/$$id $$(basename $$sby) $$arg) >$$log 2>&1 && \
   [[ "$$(awk '{ print $$1; exit }' $(FORMAL_DIR)/$$id/status 2>/dev/null)" == PASS ]]; then
  status=PASS
fi
echo "$$status $$(( $$(date +%s) - start ))" >$(FORMAL_DIR)/$$id.result
endef
export FORMAL_TASK

# ----------------------------------------------------------------------------
# Proof runner
# ----------------------------------------------------------------------------

# Every task runs, FORMAL_JOBS at a time, and the results are printed in a
# fixed order. A passed prove task holds at every depth, and k is the
# induction length where smtbmc leads. Any failure, error, time-out or missing
# file fails the target.
define FORMAL_RUN
fail=0
command -v $(SBY) >/dev/null || { echo "formal: FAIL $(SBY) not found" >&2; exit 1; }
for dir in $(FORMAL_EXPECT); do
  ls $$dir/*.sby >/dev/null 2>&1 || { echo "formal: FAIL $$dir has no .sby file"; fail=1; }
done
rm -rf $(FORMAL_DIR)
mkdir -p $(FORMAL_DIR)
start=$$(date +%s)

# Task list
list=()
for sby in $(FORMAL_SBY); do
  tasks=$$($(SBY) --dumptasks $$sby) || { echo "formal: FAIL $$sby unreadable"; fail=1; continue; }
  [[ -n "$$tasks" ]] || tasks=-
  for task in $$tasks; do list+=("$$sby" "$$task"); done
done

# Runs
order=()
for first in $(FORMAL_FIRST); do
  for ((i = 0; i < $${#list[@]}; i += 2)); do
    name=$$(basename $${list[i]} .sby)
    [[ $${name}_$${list[i+1]} == "$$first" || ( $$name == "$$first" && $${list[i+1]} == - ) ]] && \
      order+=("$${list[i]}" "$${list[i+1]}")
  done
done
for ((i = 0; i < $${#list[@]}; i += 2)); do
  name=$$(basename $${list[i]} .sby)
  [[ " $(FORMAL_FIRST) " == *" $${name}_$${list[i+1]} "* || " $(FORMAL_FIRST) " == *" $$name "* ]] || \
    order+=("$${list[i]}" "$${list[i+1]}")
done
printf '%s\n' "$${order[@]}" | xargs -d '\n' -n 2 -P $(FORMAL_JOBS) bash -c "$$FORMAL_TASK" task || true

# Results
for ((i = 0; i < $${#list[@]}; i += 2)); do
  sby=$${list[i]} task=$${list[i+1]}
  name=$$(basename $$sby .sby)
  if [[ $$task == - ]]; then id=$$name; arg=; else id=$${name}_$$task; arg=$$task; fi
  cfg=$$($(SBY) --dumpcfg $$sby $$arg) || cfg=
  mode=$$(awk '$$1 == "mode" { print $$2; exit }' <<<"$$cfg")
  depth=$$(awk '$$1 == "depth" { print $$2; exit }' <<<"$$cfg")
  engine=$$(awk '/^\[engines\]/ { e = 1; next } /^\[/ { e = 0 } e && NF && !/^#/ { printf "%s%s %s", n++ ? ", " : "", $$1, $$NF }' <<<"$$cfg")
  if [[ $$mode == prove && $$engine == smtbmc* ]]; then depth="unbounded, k $${depth:-20}";
  elif [[ $$mode == prove ]]; then depth=unbounded;
  else depth="depth $${depth:-20}"; fi
  read -r status secs < $(FORMAL_DIR)/$$id.result 2>/dev/null || { status=FAIL; secs=0; }
  printf 'formal: %-4s %-26s %-6s %-15s %5s s  (%s)\n' $$status $$id "$${mode:-?}" "$$depth" $$secs "$$engine"
  [[ $$status == PASS ]] || { tail -n 15 $(FORMAL_DIR)/$$id.log; fail=1; }
done
echo "formal: $$(( $$(date +%s) - start )) s with $(FORMAL_JOBS) jobs"
[[ $$fail == 0 ]]
endef
export FORMAL_RUN

# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------

.PHONY: formal

formal:
	@TMPDIR=/tmp bash -eu -o pipefail -c "$$FORMAL_RUN"
