# Line, branch and cover point coverage

COVERAGE_LIST := dv/coverage/tests.list
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt
TEST_PLAN := doc/test_plan.rst
COVERAGE_GOAL := 90
COVERAGE_BUILD_SECONDS := 3600
COVERAGE_WALL_SCALE := 3
COVERAGE_OPT := -O0
COVERAGE_OPT_FAST := -O1
COVERAGE_FAST_ABOVE := 600
COVERAGE_COMMANDS := verilator verilator_coverage perl

.PHONY: coverage coverage-report

# Build and run every test of the list in Verilator, then merge and check the data
coverage:
	@mkdir -p $(BUILD)/coverage
	@status=0; \
	python3 dv/coverage/run_coverage.py --list $(COVERAGE_LIST) --known-issues $(KNOWN_ISSUES) \
	  --out $(BUILD)/coverage --jobs $(JOBS) --build-seconds $(COVERAGE_BUILD_SECONDS) --wall-scale $(COVERAGE_WALL_SCALE) \
	  --opt=$(COVERAGE_OPT) --opt-fast=$(COVERAGE_OPT_FAST) --fast-above $(COVERAGE_FAST_ABOVE) \
	  --build-flags "$(VERILATOR_BUILD_FLAGS)" $(TESTS) || status=1; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	exit $$status

# Report the data of the last coverage run again
coverage-report:
	python3 dv/coverage/coverage.py --data $(BUILD)/coverage --exclusions $(COVERAGE_EXCLUSIONS) \
	  --plan $(TEST_PLAN) --goal $(COVERAGE_GOAL) --known-issues $(KNOWN_ISSUES)
