# =============================================================================
# coverage.mk : RTL coverage targets
# =============================================================================

# Benches built and runs started at once, the runner's own default when empty
COVERAGE_JOBS ?=

.PHONY: coverage coverage-report

coverage: vectors
	$(PYTHON) dv/scripts/coverage.py --build $(BUILD)/cov $(if $(COVERAGE_JOBS),--jobs $(COVERAGE_JOBS)) $(BENCHES)

# Report again from the data of the last run
coverage-report:
	$(PYTHON) dv/scripts/coverage.py --build $(BUILD)/cov --report-only $(BENCHES)
