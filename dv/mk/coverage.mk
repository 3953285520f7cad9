# Line and toggle coverage of the RTL, outside CI, in its own build folder

COV_BUILD := $(BUILD)/cov
COV_FLAGS := --coverage-line --coverage-toggle
COV_VJOBS ?= 2

# Unit tests by default; COV_TESTS narrows the run, and the report names every test it merged
COV_UNIT_TESTS = $(foreach t,$(filter-out $(TOP_LEVEL_TESTS),$(TESTS)),$(if $(VKEY_$(t)),$(t)))
COV_TESTS ?= $(COV_UNIT_TESTS)

.PHONY: coverage
coverage:
	@mkdir -p $(COV_BUILD)
	@rm -f $(COV_BUILD)/*/coverage.dat $(COV_BUILD)/merged.* $(COV_BUILD)/tests.txt
	@for t in $(COV_TESTS); do \
	  echo "coverage: running $$t"; \
	  if $(MAKE) --no-print-directory BUILD=$(COV_BUILD) COVERAGE_FLAGS="$(COV_FLAGS)" VJOBS=$(COV_VJOBS) \
	    test-$$t > $(COV_BUILD)/$$t.log 2>&1; then status=pass; else status=fail; fi; \
	  if [ -f $(COV_BUILD)/$$t/coverage.dat ]; then echo "$$t $$status" >> $(COV_BUILD)/tests.txt; \
	  else echo "coverage: $$t wrote no coverage.dat ($$status)"; echo "$$t none" >> $(COV_BUILD)/tests.txt; fi; \
	done
	@ls $(COV_BUILD)/*/coverage.dat > /dev/null 2>&1 || { echo "coverage: FAIL no coverage data"; exit 1; }
	verilator_coverage --write $(COV_BUILD)/merged.dat $(COV_BUILD)/*/coverage.dat
	verilator_coverage --filter-type line --write-info $(COV_BUILD)/merged_line.info $(COV_BUILD)/merged.dat
	verilator_coverage --filter-type toggle --write-info $(COV_BUILD)/merged_toggle.info $(COV_BUILD)/merged.dat
	$(PYTHON) dv/coverage.py --line $(COV_BUILD)/merged_line.info --toggle $(COV_BUILD)/merged_toggle.info \
	  --tests $(COV_BUILD)/tests.txt --target 90
