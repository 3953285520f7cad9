# Code and functional coverage, outside CI

COV_BUILD := $(BUILD)/cov
COV_FLAGS := --coverage-line --coverage-toggle
COV_UNIT_JOBS ?= 1
COV_TOP_JOBS ?= 2
COV_WAIVERS := dv/coverage_waivers.tsv

# The top-level configurations also carry the covergroups, so that one run gives both figures. They
# are built without toggle coverage to keep their build time down, so the toggle figure of a unit
# comes from its unit tests alone.
COV_TOP_FLAGS := --coverage-line --coverage-user +define+MK_FUNC_COVER

# Every test of CI that runs a Verilator build: the unit tests with a build of their own, and the
# top-level tests of both configurations. COV_TESTS narrows a run, and the report reads every test
# of COV_ALL_TESTS that left data.
COV_UNIT_TESTS = $(foreach t,$(filter-out $(TOP_LEVEL_TESTS),$(TESTS)),$(if $(VKEY_$(t)),$(t)))
COV_TOP_TESTS = $(filter $(TEST_ORDER),$(TOP_LEVEL_TESTS))
COV_ALL_TESTS = $(COV_UNIT_TESTS) $(COV_TOP_TESTS)
COV_TESTS ?= $(COV_ALL_TESTS)
COV_RUN_UNIT = $(filter $(COV_TESTS),$(COV_UNIT_TESTS))
COV_RUN_TOP = $(filter $(COV_TESTS),$(COV_TOP_TESTS))
COV_CONFIGS = $(sort $(foreach t,$(COV_RUN_TOP),$(TOP_CONFIG_$(t))))

.PHONY: coverage coverage-run coverage-run-unit coverage-run-top coverage-report
coverage:
	@$(MAKE) --no-print-directory coverage-run
	@$(MAKE) --no-print-directory coverage-report

# Clear the data of the tests to run, then run the unit and top-level parts side by side, on
# COV_UNIT_JOBS and COV_TOP_JOBS jobs
coverage-run:
	@mkdir -p $(COV_BUILD)/results
	@for t in $(COV_TESTS); do rm -f $(COV_BUILD)/$$t/coverage.dat $(COV_BUILD)/results/$$t.status; done
	@$(MAKE) --no-print-directory BUILD=$(COV_BUILD) -j$(COV_TOP_JOBS) model > /dev/null
	@$(if $(COV_RUN_UNIT),$(MAKE) --no-print-directory coverage-run-unit,true) & \
	  $(if $(COV_RUN_TOP),$(MAKE) --no-print-directory coverage-run-top,true); wait

coverage-run-unit:
	@echo "coverage: $(words $(COV_RUN_UNIT)) unit tests, $(COV_UNIT_JOBS) at a time"
	@$(MAKE) -k --no-print-directory BUILD=$(COV_BUILD) COVERAGE_FLAGS="$(COV_FLAGS)" -j$(COV_UNIT_JOBS) \
	  VJOBS=1 $(addprefix result-,$(filter $(COV_RUN_UNIT),$(TEST_ORDER))) || true

# Build each configuration once, one thread a build, and run each test as soon as its build is done
coverage-run-top:
	@echo "coverage: $(words $(COV_RUN_TOP)) top-level tests in $(COV_CONFIGS), $(COV_TOP_JOBS) at a time"
	@$(MAKE) -k --no-print-directory BUILD=$(COV_BUILD) TOP_EXTRA_FLAGS="$(COV_TOP_FLAGS)" -j$(COV_TOP_JOBS) \
	  VJOBS=1 TOP_VJOBS=1 $(addprefix build-top-,$(COV_CONFIGS)) \
	  $(addprefix result-,$(filter $(COV_RUN_TOP),$(TEST_ORDER))) || true

# Merge what the runs left, list every test with its result, and report each unit
coverage-report:
	@rm -f $(COV_BUILD)/merged.* $(COV_BUILD)/merged_* $(COV_BUILD)/tests.txt
	@for t in $(COV_ALL_TESTS); do \
	  status=$$(cat $(COV_BUILD)/results/$$t.status 2> /dev/null || echo not-run); \
	  if [ -f $(COV_BUILD)/$$t/coverage.dat ]; then echo "$$t $$status"; else echo "$$t $$status no-data"; fi; \
	done > $(COV_BUILD)/tests.txt
	@files=$$(for t in $(COV_ALL_TESTS); do [ -f $(COV_BUILD)/$$t/coverage.dat ] && echo $(COV_BUILD)/$$t/coverage.dat; done); \
	  [ -n "$$files" ] || { echo "coverage: FAIL no coverage data"; exit 1; }; \
	  verilator_coverage --write $(COV_BUILD)/merged.dat $$files
	verilator_coverage --filter-type line --write-info $(COV_BUILD)/merged_line.info $(COV_BUILD)/merged.dat
	verilator_coverage --filter-type branch --write-info $(COV_BUILD)/merged_branch.info $(COV_BUILD)/merged.dat
	verilator_coverage --filter-type toggle --write-info $(COV_BUILD)/merged_toggle.info $(COV_BUILD)/merged.dat
	@mkdir -p $(COV_BUILD)/func
	@for t in $(COV_TOP_TESTS); do \
	  if [ -f $(COV_BUILD)/$$t/coverage.dat ]; then mkdir -p $(COV_BUILD)/func/$$t; \
	    cp $(COV_BUILD)/$$t/coverage.dat $(COV_BUILD)/func/$$t/; else rm -rf $(COV_BUILD)/func/$$t; fi; \
	done
	@$(PYTHON) dv/coverage.py --line $(COV_BUILD)/merged_line.info --branch $(COV_BUILD)/merged_branch.info \
	  --toggle $(COV_BUILD)/merged_toggle.info --tests $(COV_BUILD)/tests.txt --waivers $(COV_WAIVERS) \
	  --target 90; status=$$?; \
	  $(MAKE) --no-print-directory COVER_FUNC_BUILD=$(COV_BUILD)/func coverage-func-report || status=1; \
	  exit $$status
