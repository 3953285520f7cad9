# Acquisition of the bit-exact timing model, figures only, outside CI

ITRX_ACQ_GATES ?= 32
ITRX_ACQ_JOBS ?= 2
ITRX_ACQ_RATIOS := 1.02 1.20 1.35 1.50 1.80 2.10 2.40
ITRX_ACQ_OFFSETS := 0.003 -0.003
ITRX_ACQ_TOOL := $(BUILD)/model/bin/itrx_acq

# Two-reader channel with the TDMR tests' cross-track offsets and side reading
ITRX_ACQ_TDMR_CHANNEL := --readers 2 --cross 0.15 -0.15 --iti 0.05 --reader-delay 0.75

# Named seed bases: gate g at ratio r and offset index o uses BASE + 1000 * round(100 r) + 100 * o + g.
# The SR base is the RTL sweep's, so both runs see the same channels.
ITRX_ACQ_SR_SEED := 200000
ITRX_ACQ_TDMR_SEED := 400000

# Generate the gates of every point in parallel: folder, channel arguments, seed base
define ITRX_ACQ_GENERATE
	@mkdir -p $(1)
	@rm -f $(1)/cases.list $(1)/commands.txt
	@for r in $(ITRX_ACQ_RATIOS); do o_index=0; for o in $(ITRX_ACQ_OFFSETS); do \
	  g=0; while [ $$g -lt $(ITRX_ACQ_GATES) ]; do \
	    seed=$$(awk -v b=$(3) -v r=$$r -v o=$$o_index -v g=$$g \
	      'BEGIN { printf "%d", b + 1000 * int(100 * r + 0.5) + 100 * o + g }'); \
	    phase=$$(awk -v g=$$g -v n=$(ITRX_ACQ_GATES) 'BEGIN { printf "%.6f", (g + 0.5) / n }'); \
	    name=$(1)/r$${r}_o$${o}_g$$g; \
	    echo "$(PYTHON) $(ITR_GEN) $(2) --ratio $$r --offset $$o --phase $$phase --pattern $$((g % 4)) \
	      --seed $$seed $(call ITR_GAINS,$$r) --bits 1200 --out $$name" >> $(1)/commands.txt; \
	    echo $$name >> $(1)/cases.list; \
	    g=$$((g + 1)); \
	  done; o_index=$$((o_index + 1)); done; done
	@echo "itrx-acq: generating $$(wc -l < $(1)/cases.list) gates in $(1)"
	@xargs -P $(ITRX_ACQ_JOBS) -I {} sh -c '{} > /dev/null || exit 255' < $(1)/commands.txt
	@echo "itrx-acq: gates generated"
endef

# SR channel of the acquisition target on the RTL sweep's gates and gains
.PHONY: itrx-acq-sr
itrx-acq-sr: $(ITRX_ACQ_TOOL)
	$(call ITRX_ACQ_GENERATE,$(BUILD)/itrx_acq_sr,,$(ITRX_ACQ_SR_SEED))
	@echo "itrx-acq-sr: running the bit-exact model, log in $(BUILD)/itrx_acq_sr/model.log"
	@$(ITRX_ACQ_TOOL) --readers 1 --group $(ITRX_ACQ_GATES) $$(cat $(BUILD)/itrx_acq_sr/cases.list) \
	  > $(BUILD)/itrx_acq_sr/model.log; status=$$?; \
	  grep -E "point|gates|FAIL" $(BUILD)/itrx_acq_sr/model.log; exit $$status

# Weighted stream of both readers: both weights at 4 and THRESHOLD 36 for the doubled amplitude
ITRX_ACQ_WEIGHTED := --field 116:3:4 --field 119:3:4 --threshold 36

# Two readers, reader 0 alone with the recommended gains, then both readers with KP and KI one higher,
# first summing their terms and then as one weighted stream
.PHONY: itrx-acq-tdmr
itrx-acq-tdmr: $(ITRX_ACQ_TOOL)
	$(call ITRX_ACQ_GENERATE,$(BUILD)/itrx_acq,$(ITRX_ACQ_TDMR_CHANNEL),$(ITRX_ACQ_TDMR_SEED))
	@echo "itrx-acq-tdmr: reader 0 alone, log in $(BUILD)/itrx_acq/alone.log"
	@$(ITRX_ACQ_TOOL) --readers 2 --both 0 --detail --group $(ITRX_ACQ_GATES) $$(cat $(BUILD)/itrx_acq/cases.list) \
	  > $(BUILD)/itrx_acq/alone.log; status=$$?; \
	  grep -E "point|gates|estimator|FAIL" $(BUILD)/itrx_acq/alone.log; exit $$status
	@echo "itrx-acq-tdmr: both readers, log in $(BUILD)/itrx_acq/both.log"
	@$(ITRX_ACQ_TOOL) --readers 2 --both 1 --detail --group $(ITRX_ACQ_GATES) $$(cat $(BUILD)/itrx_acq/cases.list) \
	  > $(BUILD)/itrx_acq/both.log; status=$$?; \
	  grep -E "point|gates|estimator|FAIL" $(BUILD)/itrx_acq/both.log; exit $$status
	@echo "itrx-acq-tdmr: both readers as one weighted stream, log in $(BUILD)/itrx_acq/weighted.log"
	@$(ITRX_ACQ_TOOL) --readers 2 --both 1 $(ITRX_ACQ_WEIGHTED) --detail --group $(ITRX_ACQ_GATES) \
	  $$(cat $(BUILD)/itrx_acq/cases.list) > $(BUILD)/itrx_acq/weighted.log; status=$$?; \
	  grep -E "point|gates|estimator|FAIL" $(BUILD)/itrx_acq/weighted.log; exit $$status

# Settings and the true estimate on the gates that itrx-acq-tdmr generated
ITRX_ACQ_TDMR_RUN = @echo "itrx-acq-tdmr-check: $(1)"; \
	$(ITRX_ACQ_TOOL) --readers 2 $(1) --detail --group $(ITRX_ACQ_GATES) $$(cat $(BUILD)/itrx_acq/cases.list) \
	  > $(BUILD)/itrx_acq/check.log; status=$$?; \
	  grep -E "gates, worst|missed|estimator|FAIL" $(BUILD)/itrx_acq/check.log; exit $$status

.PHONY: itrx-acq-tdmr-check
itrx-acq-tdmr-check: $(ITRX_ACQ_TOOL)
	@test -s $(BUILD)/itrx_acq/cases.list || { echo "itrx-acq-tdmr-check: FAIL no gates, run make itrx-acq-tdmr first"; exit 1; }
	$(call ITRX_ACQ_TDMR_RUN,--both 0 --gain 1.17647)
	$(call ITRX_ACQ_TDMR_RUN,--both 1 --gain 1.17647)
	$(call ITRX_ACQ_TDMR_RUN,--both 1 --threshold 15)
	$(call ITRX_ACQ_TDMR_RUN,--both 0 --oracle both)
	$(call ITRX_ACQ_TDMR_RUN,--both 1 --oracle both)
	@echo "itrx-acq-tdmr-check: done"

# Probe of the two-reader channel, one impairment or one setting at a time, 8 gates per point
ITRX_PROBE_DIR := $(BUILD)/itrx_probe
ITRX_PROBE_RATIOS := 1.02 1.50 2.40
ITRX_PROBE_GATES := 8

# Run the model on one probe channel with the given options: channel, options
define ITRX_PROBE_RUN
	@echo "itrx-acq-tdmr-probe: channel $(1), options $(2)"
	@$(ITRX_ACQ_TOOL) --readers 2 $(2) --detail --group $(ITRX_PROBE_GATES) $$(cat $(ITRX_PROBE_DIR)/$(1)/cases.list) \
	  > $(ITRX_PROBE_DIR)/$(1)/model.log; status=$$?; \
	  grep -E "gates, worst|estimator|FAIL" $(ITRX_PROBE_DIR)/$(1)/model.log; exit $$status
endef

.PHONY: itrx-acq-tdmr-probe
itrx-acq-tdmr-probe: ITRX_ACQ_RATIOS := $(ITRX_PROBE_RATIOS)
itrx-acq-tdmr-probe: ITRX_ACQ_GATES := $(ITRX_PROBE_GATES)
itrx-acq-tdmr-probe: $(ITRX_ACQ_TOOL)
	$(call ITRX_ACQ_GENERATE,$(ITRX_PROBE_DIR)/clean,--readers 2 --reader-delay 0.75,$(ITRX_ACQ_TDMR_SEED))
	$(call ITRX_ACQ_GENERATE,$(ITRX_PROBE_DIR)/offsets,--readers 2 --cross 0.15 -0.15 --reader-delay 0.75,$(ITRX_ACQ_TDMR_SEED))
	$(call ITRX_ACQ_GENERATE,$(ITRX_PROBE_DIR)/side,--readers 2 --iti 0.05 --reader-delay 0.75,$(ITRX_ACQ_TDMR_SEED))
	$(call ITRX_ACQ_GENERATE,$(ITRX_PROBE_DIR)/tdmr,$(ITRX_ACQ_TDMR_CHANNEL),$(ITRX_ACQ_TDMR_SEED))
	$(call ITRX_ACQ_GENERATE,$(ITRX_PROBE_DIR)/tdmr_no_delay,--readers 2 --cross 0.15 -0.15 --iti 0.05,$(ITRX_ACQ_TDMR_SEED))
	$(call ITRX_ACQ_GENERATE,$(ITRX_PROBE_DIR)/tdmr_30db,$(ITRX_ACQ_TDMR_CHANNEL) --snr 30,$(ITRX_ACQ_TDMR_SEED))
	$(call ITRX_ACQ_GENERATE,$(ITRX_PROBE_DIR)/clean_20db,--readers 2 --reader-delay 0.75 --snr 20,$(ITRX_ACQ_TDMR_SEED))

# Impairments one at a time, reader 0 alone and both readers
	$(call ITRX_PROBE_RUN,clean,--both 0)
	$(call ITRX_PROBE_RUN,clean,--both 1)
	$(call ITRX_PROBE_RUN,offsets,--both 0)
	$(call ITRX_PROBE_RUN,offsets,--both 1)
	$(call ITRX_PROBE_RUN,side,--both 0)
	$(call ITRX_PROBE_RUN,side,--both 1)
	$(call ITRX_PROBE_RUN,tdmr,--both 0)
	$(call ITRX_PROBE_RUN,tdmr,--both 1)
	$(call ITRX_PROBE_RUN,tdmr_no_delay,--both 0)
	$(call ITRX_PROBE_RUN,tdmr_no_delay,--both 1)
	$(call ITRX_PROBE_RUN,tdmr_30db,--both 0)
	$(call ITRX_PROBE_RUN,tdmr_30db,--both 1)
	$(call ITRX_PROBE_RUN,clean_20db,--both 0)
	$(call ITRX_PROBE_RUN,clean_20db,--both 1)

# Amplitude of a reader at 0.85 of the track, and the gain and threshold that AGC would give
	$(call ITRX_PROBE_RUN,clean,--both 0 --gain 0.85)
	$(call ITRX_PROBE_RUN,clean,--both 1 --gain 0.85)
	$(call ITRX_PROBE_RUN,tdmr,--both 0 --gain 1.17647)
	$(call ITRX_PROBE_RUN,tdmr,--both 1 --gain 1.17647)
	$(call ITRX_PROBE_RUN,tdmr,--both 0 --threshold 15)
	$(call ITRX_PROBE_RUN,tdmr,--both 1 --threshold 15)

# Loop alone with the true frequency or phase in place of the estimate
	$(call ITRX_PROBE_RUN,tdmr,--both 0 --oracle frequency)
	$(call ITRX_PROBE_RUN,tdmr,--both 1 --oracle frequency)
	$(call ITRX_PROBE_RUN,tdmr,--both 0 --oracle phase)
	$(call ITRX_PROBE_RUN,tdmr,--both 1 --oracle phase)
	$(call ITRX_PROBE_RUN,tdmr,--both 0 --oracle both)
	$(call ITRX_PROBE_RUN,tdmr,--both 1 --oracle both)
	$(call ITRX_PROBE_RUN,clean_20db,--both 0 --oracle both)
	$(call ITRX_PROBE_RUN,clean_20db,--both 1 --oracle both)

# Pull-in of the loop on the clean channel from a known frequency error
	$(call ITRX_PROBE_RUN,clean,--both 0 --oracle both --oracle-bias 0.1)
	$(call ITRX_PROBE_RUN,clean,--both 0 --oracle both --oracle-bias 0.15)
	$(call ITRX_PROBE_RUN,clean,--both 0 --oracle both --oracle-bias 0.2)
	$(call ITRX_PROBE_RUN,clean,--both 0 --oracle both --oracle-bias -0.2)
	$(call ITRX_PROBE_RUN,clean,--both 0 --oracle both --oracle-bias 0.3)
	@echo "itrx-acq-tdmr-probe: done"

# Direction of the acquisition gains with both readers, on tuning seeds apart from both sweeps.
# The fields are written after --both 1, so KI_ACQ 19 is one octave faster than its recommended 20.
ITRX_PROBE_TUNING_SEED := 700000

.PHONY: itrx-acq-tdmr-gains
itrx-acq-tdmr-gains: ITRX_ACQ_RATIOS := $(ITRX_PROBE_RATIOS)
itrx-acq-tdmr-gains: ITRX_ACQ_GATES := $(ITRX_PROBE_GATES)
itrx-acq-tdmr-gains: $(ITRX_ACQ_TOOL)
	$(call ITRX_ACQ_GENERATE,$(ITRX_PROBE_DIR)/tuning,$(ITRX_ACQ_TDMR_CHANNEL),$(ITRX_PROBE_TUNING_SEED))
	$(call ITRX_PROBE_RUN,tuning,--both 1)
	$(call ITRX_PROBE_RUN,tuning,--both 1 --oracle frequency)
	$(call ITRX_PROBE_RUN,tuning,--both 1 --field 99:5:19)
	$(call ITRX_PROBE_RUN,tuning,--both 1 --field 99:5:19 --field 108:8:48)
	$(call ITRX_PROBE_RUN,tuning,--both 1 --field 99:5:18 --field 108:8:48)
	$(call ITRX_PROBE_RUN,tuning,--both 1 --field 99:5:18 --field 106:2:0 --field 108:8:64)
	$(call ITRX_PROBE_RUN,tuning,--both 1 --field 99:5:21)
	$(call ITRX_PROBE_RUN,tuning,--both 1 --field 108:8:0)
	$(call ITRX_PROBE_RUN,tuning,--both 1 --field 48:5:14)
	$(call ITRX_PROBE_RUN,tuning,--both 1 --field 48:5:14 --field 94:5:14)
	@echo "itrx-acq-tdmr-gains: done"

# Two-reader acquisition channel of the timing specification, sector and data rows
ITRX_ROW_SECTOR := $(ITRX_ACQ_TDMR_CHANNEL) --adjacent-format sector --adjacent-offset 0.003 --adjacent-skew 8
ITRX_ROW_DATA := $(ITRX_ACQ_TDMR_CHANNEL) --adjacent-format data --adjacent-offset 0.003
ITRX_ROW_SECTOR_SEED := 420000
ITRX_ROW_DATA_SEED := 440000
ITRX_ROW_SECTOR_TUNING_SEED := 720000
ITRX_ROW_DATA_TUNING_SEED := 740000
ITRX_ROW_TUNING_GATES := 16
ITRX_ROW_DIR := $(BUILD)/itrx_rows

# Run the bit-exact model on one row with both readers: row
define ITRX_ROW_RUN
	@echo "itrx-acq-tdmr-rows: $(1) row, both readers, log in $(ITRX_ROW_DIR)/$(1)/both.log"
	@$(ITRX_ACQ_TOOL) --readers 2 --both 1 --detail --group $(ITRX_ACQ_GATES) $$(cat $(ITRX_ROW_DIR)/$(1)/cases.list) \
	  > $(ITRX_ROW_DIR)/$(1)/both.log; status=$$?; \
	  grep -E "point|gates|estimator|FAIL" $(ITRX_ROW_DIR)/$(1)/both.log; exit $$status
endef

.PHONY: itrx-acq-tdmr-rows
itrx-acq-tdmr-rows: $(ITRX_ACQ_TOOL)
	$(call ITRX_ACQ_GENERATE,$(ITRX_ROW_DIR)/sector,$(ITRX_ROW_SECTOR),$(ITRX_ROW_SECTOR_SEED))
	$(call ITRX_ACQ_GENERATE,$(ITRX_ROW_DIR)/data,$(ITRX_ROW_DATA),$(ITRX_ROW_DATA_SEED))
	$(call ITRX_ROW_RUN,sector)
	$(call ITRX_ROW_RUN,data)
	@echo "itrx-acq-tdmr-rows: done"

# Tuning gates of both rows, for the choice of the two-reader loop only
.PHONY: itrx-acq-tdmr-tuning
itrx-acq-tdmr-tuning: ITRX_ACQ_GATES := $(ITRX_ROW_TUNING_GATES)
itrx-acq-tdmr-tuning:
	$(call ITRX_ACQ_GENERATE,$(ITRX_ROW_DIR)/tuning_sector,$(ITRX_ROW_SECTOR),$(ITRX_ROW_SECTOR_TUNING_SEED))
	$(call ITRX_ACQ_GENERATE,$(ITRX_ROW_DIR)/tuning_data,$(ITRX_ROW_DATA),$(ITRX_ROW_DATA_TUNING_SEED))

# Candidates of the two-reader loop in the double-precision model on the tuning gates, and the
# bit-exact model on the same gates for comparison. Candidate b reads a noiseless twin of each gate.
ITRX_CANDIDATES := present a b c ca cb
ITRX_TDMR_MODEL := $(PYTHON) dv/gen/tdmr_acq_model.py

.PHONY: itrx-tdmr-candidates
itrx-tdmr-candidates: itrx-acq-tdmr-tuning $(ITRX_ACQ_TOOL)
	@for row in tuning_sector tuning_data; do \
	  sed 's/--out \([^ ]*\)/--out \1_clean --cross 0 0 --iti 0 --snr 200/' $(ITRX_ROW_DIR)/$$row/commands.txt \
	    > $(ITRX_ROW_DIR)/$$row/clean.txt; \
	done
	@echo "itrx-tdmr-candidates: generating the noiseless twins"
	@cat $(ITRX_ROW_DIR)/tuning_sector/clean.txt $(ITRX_ROW_DIR)/tuning_data/clean.txt | \
	  xargs -P $(ITRX_ACQ_JOBS) -I {} sh -c '{} > /dev/null || exit 255'
	@rm -f $(ITRX_ROW_DIR)/candidates.txt
	@for row in tuning_sector tuning_data; do for c in $(ITRX_CANDIDATES); do \
	  echo "$(ITRX_TDMR_MODEL) --candidate $$c --group $(ITRX_ROW_TUNING_GATES) \
	    $$(cat $(ITRX_ROW_DIR)/$$row/cases.list | tr '\n' ' ') > $(ITRX_ROW_DIR)/$$row/$$c.log" \
	    >> $(ITRX_ROW_DIR)/candidates.txt; \
	done; done
	@echo "itrx-tdmr-candidates: running $$(wc -l < $(ITRX_ROW_DIR)/candidates.txt) candidate runs"
	@xargs -P $(ITRX_ACQ_JOBS) -I {} sh -c '{} || exit 255' < $(ITRX_ROW_DIR)/candidates.txt
	@for row in tuning_sector tuning_data; do \
	  $(ITRX_ACQ_TOOL) --readers 2 --both 1 --group $(ITRX_ROW_TUNING_GATES) $$(cat $(ITRX_ROW_DIR)/$$row/cases.list) \
	    > $(ITRX_ROW_DIR)/$$row/bit_exact.log || exit 1; \
	  for c in $(ITRX_CANDIDATES); do printf '%s ' $$row; tail -n 1 $(ITRX_ROW_DIR)/$$row/$$c.log; done; \
	  printf '%s bit-exact present: ' $$row; tail -n 1 $(ITRX_ROW_DIR)/$$row/bit_exact.log; \
	done

# Combined two-reader stream in RTL on the sector row: the zone row of each ratio with both
# readers, the two-reader gains, WEIGHT0 = WEIGHT1 = 4 and THRESHOLD 36
ITRX_COMBINE_ZONE = --readers 2 --reader-delay 0.75 --both-readers $(call ITR_TDMR_GAINS,$(1)) \
	--weights 4 4 --threshold 36

# Three gates of the sector row from their own seed base, judged on the target (CI)
ITRX_COMBINE_SEED := 460000
ITRX_COMBINE_CASES := c102p:1.02:0.003:0:0 c150n:1.50:-0.003:1:5 c240p:2.40:0.003:0:10
$(BUILD)/itr_tdmr_combine/cases.list: $(ITR_GEN) dv/mk/itrx_acq.mk
	@mkdir -p $(dir $@)
	@rm -f $@
	@for c in $(ITRX_COMBINE_CASES); do \
	  set -- $$(echo $$c | tr ':' ' '); \
	  seed=$$(awk -v b=$(ITRX_COMBINE_SEED) -v r=$$2 -v o=$$4 -v g=$$5 \
	    'BEGIN { printf "%d", b + 1000 * int(100 * r + 0.5) + 100 * o + g }'); \
	  $(PYTHON) $(ITR_GEN) $(ITRX_ROW_SECTOR) --ratio $$2 --offset $$3 --phase 0.5 --pattern $$(($$5 % 4)) \
	    --seed $$seed $(call ITRX_COMBINE_ZONE,$$2) --bits 1200 --out $(dir $@)$$1 > /dev/null || exit 1; \
	  echo $$1 >> $@; \
	done
$(eval $(call vtest,itr_tdmr_combine,mk_itr_tb,$(ITR_TB_F),-GREADERS=2,+list=cases.list +clean))
build-itr_tdmr_combine: $(BUILD)/itr_tdmr_combine/cases.list
KNOWN_FAIL += itr_tdmr_combine

# Both rows' sweep gates in RTL with the combined stream, outside CI. Every gate of a ratio takes
# the same zone row, so the row is generated once per ratio and the samples are linked.
ITRX_RTL_DIR := $(BUILD)/itrx_rtl

.PHONY: itr-acq-rtl-tdmr
itr-acq-rtl-tdmr: build-itr_tdmr
	@test -s $(ITRX_ROW_DIR)/sector/cases.list && test -s $(ITRX_ROW_DIR)/data/cases.list \
	  || { echo "itr-acq-rtl-tdmr: FAIL no gates, run make itrx-acq-tdmr-rows first"; exit 1; }
	@for row in sector data; do \
	  dir=$(ITRX_RTL_DIR)/$$row; rm -rf $$dir; mkdir -p $$dir; \
	  for r in $(ITRX_ACQ_RATIOS); do \
	    $(PYTHON) $(ITR_GEN) --ratio $$r --bits 200 $(call ITRX_COMBINE_ZONE,$$r) --out $$dir/zone_$$r > /dev/null || exit 1; \
	  done; \
	  while read prefix; do \
	    name=$$(basename $$prefix); r=$$(echo $$name | sed 's/^r\([0-9.]*\)_.*/\1/'); \
	    ln -s $(CURDIR)/$$prefix.samples $$dir/$$name.samples; \
	    ln -s $(CURDIR)/$$prefix.truth $$dir/$$name.truth; \
	    cp $$dir/zone_$$r.zone $$dir/$$name.zone; \
	    echo "$$name $${name%_g*}" >> $$dir/cases.list; \
	  done < $(ITRX_ROW_DIR)/$$row/cases.list; \
	  echo "itr-acq-rtl-tdmr: $$row row, $$(wc -l < $$dir/cases.list) gates, log in $$dir/sim.log"; \
	  (cd $$dir && $(abspath $(BUILD))/vbuild/$(VKEY_itr_tdmr)/sim +list=cases.list +points +clean > sim.log 2>&1); \
	  grep -E "point|Fatal" $$dir/sim.log; \
	  echo "itr-acq-rtl-tdmr: $$row row, $$(grep -c 'whole gate' $$dir/sim.log) gates measured, \
	    $$(grep 'whole gate' $$dir/sim.log | awk '$$NF != 0' | wc -l) slipped"; \
	done
