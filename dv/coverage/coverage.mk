# line and branch coverage of the shipped RTL, merged from the instrumented
# test runs in $(BUILD)/$(SIM)-cov

VERILATOR_COVERAGE ?= verilator_coverage
COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_RUNS := $(BUILD)/$(SIM)-cov
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt
COVERAGE_PLAN := doc/verification.rst
COVERAGE_MIN := 90

# Run after the tests when both are asked for in one call, and never
# start a test from here, so that CI runs each test once.
.PHONY: coverage
coverage: $(filter test,$(MAKECMDGOALS))
	@mkdir -p $(COVERAGE_DIR)
	@rm -f $(COVERAGE_DIR)/merged.dat $(COVERAGE_DIR)/tests.txt
	@for test in $(COVERED_TESTS); do echo "$$test"; done > $(COVERAGE_DIR)/tests.txt
	@python3 dv/scripts/coverage_report.py \
	    --runs $(COVERAGE_RUNS) --tests $(COVERAGE_DIR)/tests.txt \
	    --merge-tool "$(VERILATOR_COVERAGE)" --merged $(COVERAGE_DIR)/merged.dat \
	    --units rtl/smn_npu.f --exclusions $(COVERAGE_EXCLUSIONS) \
	    --plan $(COVERAGE_PLAN) --minimum $(COVERAGE_MIN) \
	    --detail $(COVERAGE_DIR)/uncovered.txt --known $(KNOWN_FAILURES)
