# =============================================================================
# coverage.mk : RTL coverage targets
# =============================================================================

.PHONY: coverage coverage-report

coverage: vectors
	$(PYTHON) dv/scripts/coverage.py --build $(BUILD)/cov $(BENCHES)

# Report again from the data of the last run
coverage-report:
	$(PYTHON) dv/scripts/coverage.py --build $(BUILD)/cov --report-only $(BENCHES)
