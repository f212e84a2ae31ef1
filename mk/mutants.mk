# ============================================================================
# mutants.mk : mutation runs of the unit tests
# ============================================================================

MUTANTS_JOBS ?= 3
MUTANTS_ARGS ?=

.PHONY: mutants mutants-draw

# MUTANTS_ARGS takes mutant ids or run.py options
mutants:
	$(PYTHON) dv/mutants/run.py -j $(MUTANTS_JOBS) $(MUTANTS_ARGS)

mutants-draw:
	$(PYTHON) dv/mutants/draw.py
