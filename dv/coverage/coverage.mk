# COVERAGE

COV_MIN ?= 90

# The regular Verilator test builds carry line and branch coverage, so every
# sim-verilator-<test> run leaves its coverage.dat in its test folder.
COV_DIR := $(BUILD)/verilator

.PHONY: coverage-report
coverage-report:
	@for t in $(COV_TESTS); do test -s $(COV_DIR)/$$t/coverage.dat || \
	  { echo "coverage: no data from $$t"; exit 1; }; done
	verilator_coverage --write $(COV_DIR)/merged.dat $(COV_TESTS:%=$(COV_DIR)/%/coverage.dat)
	verilator_coverage --filter-type line --write-info $(COV_DIR)/line.info $(COV_DIR)/merged.dat
	verilator_coverage --filter-type branch --write-info $(COV_DIR)/branch.info $(COV_DIR)/merged.dat
	$(PYTHON) dv/coverage/report.py --lines $(COV_DIR)/line.info --branches $(COV_DIR)/branch.info \
	  --exclude dv/coverage/exclusions.txt --min $(COV_MIN) \
	  --results $(COV_TESTS:%=$(COV_DIR)/%/results.xml) \
	  --cover-points $(wildcard $(COV_TESTS:%=$(COV_DIR)/%/coverage_*.xml) $(TESTS:%=$(BUILD)/sim/%/coverage_*.xml)) --out $(COV_DIR)/report.txt
