# Top-level round trips of the two-reader build through the channel generator

TDMR_TESTS := rt_tdmr_write_read rt_tdmr_switch rt_tdmr_reset rt_tdmr_gain rt_tdmr_combine \
	rt_tdmr_erase rt_tdmr_adapt rt_tdmr_servo

# Channel of both readers: cross-track offsets in track pitches and side reading of the
# adjacent tracks, as dv/gen/channel.py takes them, with commas for spaces
TDMR_SNR ?= 30
TDMR_CHANNEL ?= --cross,0.15,-0.15,--iti,0.05

# The first gain case, chosen with the model's earlier three-window acquisition. With the six-window
# estimator the model fails this sector with both readers too (ITER), so rt_tdmr_gain now compares
# both records with the model and requires no gain; rt_tdmr_combine holds the combining case.
TDMR_SNR_rt_tdmr_gain ?= 19.5
TDMR_CHANNEL_rt_tdmr_gain ?= --cross,0.1,-0.1,--iti,0
TDMR_SEED_rt_tdmr_gain ?= 1
TDMR_RATIO_rt_tdmr_gain ?= 1.02

# The combining case: the point that tdmr-gain-search below chose, on rt_tdmr_gain's sector
TDMR_SNR_rt_tdmr_combine ?= 19.5
TDMR_CHANNEL_rt_tdmr_combine ?= --cross,0.1,-0.1,--iti,0
TDMR_SEED_rt_tdmr_combine ?= 2
TDMR_RATIO_rt_tdmr_combine ?= 1.02

# Adaptation run: six sectors at 1.02 from reader 0's taps scaled by 0.7 and a moved target, with
# the step sizes of the one-reader adaptation runs, at the default SNR and channel, and timing
# recovery on both readers with the zone description's gains one step higher
TDMR_ADAPT_ROWS := --set 0 --ratio 1.02 --seed 0x1D2C --lms 9 9 127 127 --det-adapt 10 10 \
	--tap-scale 0.7 --target-offset -16 16 --timing-gains 13 3 21 3 --both-readers

tdmr_snr = $(or $(TDMR_SNR_$(1)),$(TDMR_SNR))
tdmr_channel = $(or $(TDMR_CHANNEL_$(1)),$(TDMR_CHANNEL))
tdmr_fit = $(PYTHON) dv/gen/tdmr_eq_fit.py --snr $(call tdmr_snr,$(1)) $(subst $(comma), ,$(call tdmr_channel,$(1)))
comma := ,

# Equalizer and detector rows fitted to both readers, and to reader 0 alone
$(BUILD)/%/tdmr_eq.txt: dv/gen/tdmr_eq_fit.py dv/gen/channel.py dv/mk/tdmr.mk
	@mkdir -p $(dir $@)
	$(call tdmr_fit,$*) --out $@

$(BUILD)/%/tdmr_eq_alone.txt: dv/gen/tdmr_eq_fit.py dv/gen/channel.py dv/mk/tdmr.mk
	@mkdir -p $(dir $@)
	$(call tdmr_fit,$*) --alone --out $@

# Rows of the adaptation run from the joint fit
$(BUILD)/rt_tdmr_adapt/tdmr_rows.txt: $(BUILD)/rt_tdmr_adapt/tdmr_eq.txt dv/gen/rt_rows.py
	$(PYTHON) dv/gen/rt_rows.py $(TDMR_ADAPT_ROWS) --eq $< --out $@

define tdmr_test
$(eval $(call toptest,$(1),tdmr,\
	+root=$(CURDIR) +python=$(PYTHON) +snr=$(call tdmr_snr,$(1)) +outdir=$(abspath $(BUILD)/$(1)) \
	+eq=$(abspath $(BUILD)/$(1)/tdmr_eq.txt) +eq_alone=$(abspath $(BUILD)/$(1)/tdmr_eq_alone.txt) \
	+rows=$(abspath $(BUILD)/$(1)/tdmr_rows.txt) \
	+tdmr_channel=$(call tdmr_channel,$(1)) +tdmr_seed=$(or $(TDMR_SEED_$(1)),1) +tdmr_ratio=$(or $(TDMR_RATIO_$(1)),1.5) \
	+model_bin=$(abspath $(BUILD))/model/bin))
build-$(1): $(BUILD)/$(1)/tdmr_eq.txt $(BUILD)/$(1)/tdmr_eq_alone.txt $(BUILD)/model/bin/read_chain
endef

$(foreach t,$(TDMR_TESTS),$(eval $(call tdmr_test,$(t))))
build-rt_tdmr_adapt: $(BUILD)/rt_tdmr_adapt/tdmr_rows.txt
build-rt_tdmr_servo: $(BUILD)/model/bin/servo_chain_vectors

# Combining case search, on the model alone and written down before any RTL run of its result.
# The sector is rt_tdmr_gain's (23 x 152 code, ratio 1.02, payload seed 0x7D4000096A170001,
# scrambler 0x4A1E, reader delay 1.25 samples, offsets of +0.1 and -0.1 pitch, no side reading).
# Every SNR and channel seed of the grid is read on the joint-fit set with two readers and on the
# reader 0 set with two readers and with one. A point qualifies when the joint set gives OK in at
# most 5 LDPC iterations and the reader 0 set gives ITER in both runs, so the loss is the
# decoder's and not the sync mark's. The lowest qualifying SNR is taken, then the lowest seed.
TDMR_SEARCH_SNRS := 19.5 20.0 20.5
TDMR_SEARCH_SEEDS := 1 2 3 4 5 6 7 8
TDMR_SEARCH_CHANNEL := --cross 0.1 -0.1 --iti 0
TDMR_SEARCH_RATIO := 1.0200
TDMR_SEARCH_RATIO_Q := 0x4147AE
TDMR_SEARCH_LEAD := 30000
TDMR_SEARCH := $(BUILD)/tdmr_search
TDMR_SEARCH_BIN := $(BUILD)/model/bin

# Joint and reader 0 fits of one SNR
$(TDMR_SEARCH)/fit_%/rows.txt: dv/gen/tdmr_eq_fit.py dv/gen/rt_rows.py dv/gen/channel.py dv/mk/tdmr.mk
	@mkdir -p $(dir $@)
	$(PYTHON) dv/gen/tdmr_eq_fit.py --snr $* $(TDMR_SEARCH_CHANNEL) --out $(dir $@)eq.txt > $(dir $@)fit.log
	$(PYTHON) dv/gen/tdmr_eq_fit.py --snr $* $(TDMR_SEARCH_CHANNEL) --alone --out $(dir $@)eq_alone.txt >> $(dir $@)fit.log
	$(PYTHON) dv/gen/rt_rows.py --set 2 --ratio $(TDMR_SEARCH_RATIO) --seed 0x4A1E --eq $(dir $@)eq.txt --out $(dir $@)rows2.txt
	$(PYTHON) dv/gen/rt_rows.py --set 9 --ratio $(TDMR_SEARCH_RATIO) --seed 0x4A1E --eq $(dir $@)eq_alone.txt --out $(dir $@)rows9.txt
	cat $(dir $@)rows2.txt $(dir $@)rows9.txt > $@

# The written sector, from the write path model
$(TDMR_SEARCH)/gain.bits: $(TDMR_SEARCH_BIN)/wpath_vectors dv/mk/tdmr.mk
	@mkdir -p $(dir $@)
	$(TDMR_SEARCH_BIN)/wpath_vectors dv/tests/cases/codes code_23x152 $(TDMR_SEARCH_RATIO_Q) 200 24 \
	  0x6D9C37 0 0 0 32 0xC3A5 0 0x4A1E 0x7D4000096A170001 $(TDMR_SEARCH)/gain > /dev/null
	grep -v '^//' $(TDMR_SEARCH)/gain_pins.txt | awk '{print $$2, $$3}' > $@

# One grid point: SNR_SEED. Row 0 of both sets takes the generator's READER_DELAY row.
define tdmr_search_point
$(TDMR_SEARCH)/$(1)_$(2)/result.txt: $(TDMR_SEARCH)/fit_$(1)/rows.txt $(TDMR_SEARCH)/gain.bits $(TDMR_SEARCH_BIN)/read_chain
	@mkdir -p $$(dir $$@)
	$(PYTHON) dv/gen/channel.py --bits-file $(TDMR_SEARCH)/gain.bits --readers 2 $(TDMR_SEARCH_CHANNEL) \
	  --ratio $(TDMR_SEARCH_RATIO) --reader-delay 1.25 --seed $(2) --tail 200 --snr $(1) \
	  --out $$(dir $$@)gain > $$(dir $$@)gen.log
	awk -v zone=$$$$(grep -v '^#' $$(dir $$@)gain.zone | head -n 1) '$$$$2 == 0 {$$$$3 = zone} {print}' \
	  $(TDMR_SEARCH)/fit_$(1)/rows.txt > $$(dir $$@)rows.txt
	@set -e; set -- $$$$(sed -n 's/^# cycles [0-9]* readers 2 gate \([0-9]*\) stop \([0-9]*\)$$$$/\1 \2/p' $$(dir $$@)gain.samples); \
	for run in "2 2 both" "2 9 alone2" "1 9 alone1"; do \
	  set -- $$$$1 $$$$2 $$$$run; \
	  $(TDMR_SEARCH_BIN)/read_chain --readers $$$$3 --code dv/tests/cases/codes code_23x152 --rows $$(dir $$@)rows.txt \
	    --samples $$(dir $$@)gain.samples --gate $$$$1 $$$$(($$$$2 + 23)) $$$$4 0x6A11 --reset-lead $(TDMR_SEARCH_LEAD) \
	    > $$(dir $$@)$$$$5.model; \
	  set -- $$$$1 $$$$2; \
	done
	@printf 'snr %s seed %s' $(1) $(2) > $$@.tmp
	@for run in both alone2 alone1; do \
	  awk -v run=$$$$run '/^gate 0 /{printf " %s %s %s", run, $$$$6, $$$$8}' $$(dir $$@)$$$$run.model >> $$@.tmp; \
	done
	@echo >> $$@.tmp
	@mv $$@.tmp $$@
endef

$(foreach snr,$(TDMR_SEARCH_SNRS),$(foreach seed,$(TDMR_SEARCH_SEEDS),\
	$(eval $(call tdmr_search_point,$(snr),$(seed)))))

# Every point's statuses and iterations, then the choice by the rule above
.PHONY: tdmr-gain-search
tdmr-gain-search: $(foreach snr,$(TDMR_SEARCH_SNRS),$(foreach seed,$(TDMR_SEARCH_SEEDS),$(TDMR_SEARCH)/$(snr)_$(seed)/result.txt))
	@cat $^ > $(TDMR_SEARCH)/results.txt
	@cat $(TDMR_SEARCH)/results.txt
	@awk '$$6 == 0 && $$7 <= 5 && $$9 == 1 && $$12 == 1 {print "tdmr-gain-search: chosen snr " $$2 " seed " $$4; found = 1; exit} \
	  END {if (!found) {print "tdmr-gain-search: FAIL no point of the grid qualifies"; exit 1}}' $(TDMR_SEARCH)/results.txt
