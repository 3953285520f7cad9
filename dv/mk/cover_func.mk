# Functional coverage of the top-level tests, outside CI: both configurations are built with the
# covergroups of dv/tb/top/mk_tb_cover.sv into their own folder, every top-level test of CI runs
# there, and the coverage files of both builds are merged and printed bin by bin

COVER_FUNC_BUILD ?= $(BUILD)/cov-func
COVER_FUNC_FLAGS := +define+MK_FUNC_COVER --coverage-user
COVER_FUNC_JOBS ?= $(JOBS)
VERILATOR_COVERAGE ?= verilator_coverage

.PHONY: coverage-func coverage-func-report
coverage-func:
	@rm -rf $(COVER_FUNC_BUILD)/results && mkdir -p $(COVER_FUNC_BUILD)/results
	@for t in $(TOP_LEVEL_TESTS); do rm -f $(COVER_FUNC_BUILD)/$$t/coverage.dat; done
	@$(MAKE) --no-print-directory BUILD=$(COVER_FUNC_BUILD) -j$(COVER_FUNC_JOBS) model > /dev/null
	@for c in $(sort $(TOP_USED)); do \
	  $(MAKE) --no-print-directory BUILD=$(COVER_FUNC_BUILD) TOP_EXTRA_FLAGS="$(COVER_FUNC_FLAGS)" \
	    VJOBS=$(TEST_VJOBS) TOP_VJOBS=$(TEST_TOP_VJOBS) build-top-$$c || exit 1; \
	done
	@$(MAKE) -k --no-print-directory BUILD=$(COVER_FUNC_BUILD) TOP_EXTRA_FLAGS="$(COVER_FUNC_FLAGS)" \
	  -j$(COVER_FUNC_JOBS) VJOBS=$(TEST_VJOBS) TOP_VJOBS=$(TEST_TOP_VJOBS) \
	  $(addprefix result-,$(filter $(TEST_ORDER),$(TOP_LEVEL_TESTS))) || true
	@$(PYTHON) dv/summary.py $(COVER_FUNC_BUILD)/results "$(TOP_LEVEL_TESTS)" "$(KNOWN_FAIL)" | tail -1
	@$(MAKE) --no-print-directory coverage-func-report

# Merge the coverage files that the runs left and print every bin
coverage-func-report:
	@files=""; missing=""; \
	for t in $(TOP_LEVEL_TESTS); do \
	  if [ -f $(COVER_FUNC_BUILD)/$$t/coverage.dat ]; then files="$$files $(COVER_FUNC_BUILD)/$$t/coverage.dat"; \
	  else missing="$$missing $$t"; fi; \
	done; \
	if [ -n "$$missing" ]; then echo "coverage-func: no coverage file from:$$missing"; fi; \
	if [ -z "$$files" ]; then echo "coverage-func: FAIL no coverage file"; exit 1; fi; \
	$(VERILATOR_COVERAGE) --write $(COVER_FUNC_BUILD)/merged.dat $$files \
	  || { echo "coverage-func: FAIL verilator_coverage could not merge"; exit 1; }; \
	$(VERILATOR_COVERAGE) $(COVER_FUNC_BUILD)/merged.dat > $(COVER_FUNC_BUILD)/summary.txt \
	  || { echo "coverage-func: FAIL verilator_coverage could not read the merge"; exit 1; }; \
	$(PYTHON) dv/cover_report.py $(COVER_FUNC_BUILD)/merged.dat $(COVER_FUNC_BUILD)/summary.txt
