# Acquisition of the bit-exact timing model on two-reader channels with the TDMR tests' offsets,
# reader 0 alone and both readers on the same samples, figures only, outside CI

ITRX_ACQ_GATES ?= 2
ITRX_ACQ_DIR := $(BUILD)/itrx_acq
ITRX_ACQ_RATIOS := 1.02 1.2 1.35 1.5 1.8 2.1 2.4
ITRX_ACQ_CHANNEL := --readers 2 --cross 0.15 -0.15 --iti 0.05 --reader-delay 0.75 --bits 1200

# Named seed base: gate g at ratio r and offset index o uses 400000 + 1000 * round(100 r) + 100 * o + g
ITRX_ACQ_SEED := 400000

.PHONY: itrx-acq-tdmr
itrx-acq-tdmr: $(BUILD)/model/bin/itrx_acq
	@mkdir -p $(ITRX_ACQ_DIR)
	@rm -f $(ITRX_ACQ_DIR)/cases.list
	@for r in $(ITRX_ACQ_RATIOS); do for o in 0 1; do g=0; while [ $$g -lt $(ITRX_ACQ_GATES) ]; do \
	  offset=$$([ $$o = 0 ] && echo 0.003 || echo -0.003); \
	  seed=$$(awk -v r=$$r -v o=$$o -v g=$$g 'BEGIN {print $(ITRX_ACQ_SEED) + 1000 * int(100 * r + 0.5) + 100 * o + g}'); \
	  phase=$$(awk -v g=$$g 'BEGIN {printf "%.4f", (g + 0.5) / $(ITRX_ACQ_GATES)}'); \
	  name=$(ITRX_ACQ_DIR)/r$${r}_o$${o}_g$$g; \
	  $(PYTHON) dv/gen/channel.py $(ITRX_ACQ_CHANNEL) --ratio $$r --offset $$offset --phase $$phase \
	    --pattern $$((g % 4)) --seed $$seed --out $$name > /dev/null || exit 1; \
	  echo $$name >> $(ITRX_ACQ_DIR)/cases.list; echo "itrx-acq-tdmr: case $$name"; \
	  g=$$((g + 1)); done; done; done
	@echo "itrx-acq-tdmr: reader 0 alone"
	@$(BUILD)/model/bin/itrx_acq --readers 2 --both 0 $$(cat $(ITRX_ACQ_DIR)/cases.list) | tee $(ITRX_ACQ_DIR)/alone.log
	@echo "itrx-acq-tdmr: both readers, KP and KI one higher"
	@$(BUILD)/model/bin/itrx_acq --readers 2 --both 1 $$(cat $(ITRX_ACQ_DIR)/cases.list) | tee $(ITRX_ACQ_DIR)/both.log
