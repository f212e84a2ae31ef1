# ============================================================================
# coverage.mk : RTL line, branch and cover-point coverage
# ============================================================================

COVERAGE_OUT  := $(BUILD)/coverage
COVERAGE_DATA := $(COVERAGE_OUT)/data
COVERAGE_ARGS ?=

.PHONY: coverage-report

# make test on fresh counts, then the report. Both run even if a test
# fails, and either failing fails the target.
coverage:
	rm -rf $(COVERAGE_DATA)
	status=0; \
	$(MAKE) --no-print-directory test COVERAGE=1 || status=1; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	exit $$status

# Report on the counts of the last make test
coverage-report:
	$(PYTHON) dv/coverage/report.py --data $(COVERAGE_DATA) --out $(COVERAGE_OUT) $(COVERAGE_ARGS)
