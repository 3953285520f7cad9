# Write path model, target codes and top-level write tests

# Every test builds its own parity tool, so tests run in parallel share no outputs
MODELW_CODES := $(CURDIR)/dv/tests/cases/codes
MODELW_SRC := $(abspath $(sort $(wildcard dv/model/src/wr_*.c)))

# Regenerate the target codes
.PHONY: codes
codes:
	$(PYTHON) dv/gen/make_codes.py dv/tests/cases/codes

# Model self-test: CRC, scrambler, loader checks, encoder against the parity tool
TESTS += model_w
.PHONY: build-model_w run-model_w test-model_w
build-model_w:
	@mkdir -p $(BUILD)/model_w
	$(MODEL_CC) $(MODEL_CFLAGS) dv/model/tools/wr_selftest.c $(MODELW_SRC) -o $(BUILD)/model_w/wr_selftest
	$(MODEL_CC) $(MODEL_CFLAGS) dv/model/tools/parity_check.c -o $(BUILD)/model_w/parity_check
run-model_w:
	$(BUILD)/model_w/wr_selftest $(MODELW_CODES) $(BUILD)/model_w
	@set -e; for c in code_23x152 code_17x152; do \
	  $(BUILD)/model_w/parity_check -t $(MODELW_CODES)/$${c}_dec.hex $(BUILD)/model_w/$${c}_good.bits; \
	  if $(BUILD)/model_w/parity_check -t $(MODELW_CODES)/$${c}_dec.hex $(BUILD)/model_w/$${c}_bad.bits; then \
	    echo "model_w: parity check missed a flipped bit in $$c"; exit 1; fi; \
	  echo "model_w: parity check caught the flipped bit in $$c"; \
	done
	@echo "model_w: regenerating the target codes"
	$(PYTHON) dv/gen/make_codes.py $(BUILD)/model_w/codes
	diff -r $(MODELW_CODES) $(BUILD)/model_w/codes
	@echo "model_w: committed codes match their generator"
	@echo "model_w: PASS"
test-model_w: build-model_w
	@$(MAKE) --no-print-directory run-model_w

# Top-level write tests against the model, each with its own parity tool
define modelw_test
$(eval $(call toptest,$(1),sr,+codes=$(MODELW_CODES) +parity=$(abspath $(BUILD)/$(1)/parity_check)))
build-$(1): $(BUILD)/$(1)/parity_check
$(BUILD)/$(1)/parity_check: dv/model/tools/parity_check.c
	@mkdir -p $$(dir $$@)
	$(MODEL_CC) $(MODEL_CFLAGS) $$< -o $$@
endef

$(eval $(call modelw_test,write_basic))
$(eval $(call modelw_test,write_errors))
$(eval $(call modelw_test,write_random))
$(eval $(call modelw_test,write_drop))
