# ============================================================================
# mutants.mk : mutation runs of the unit tests
# ============================================================================

MUTANTS_JOBS ?= 3
MUTANTS_ARGS ?=

.PHONY: mutants-draw

# Every row of dv/mutants/mutants.tsv on its own copy under build/mutants/,
# at most three at a time. MUTANTS_ARGS takes ids or run.py options.
mutants:
	$(PYTHON) dv/mutants/run.py -j $(MUTANTS_JOBS) $(MUTANTS_ARGS)

# Adds rows up to 15 control and 15 datapath lines; existing rows are kept.
mutants-draw:
	$(PYTHON) dv/mutants/draw.py
