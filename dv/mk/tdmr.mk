# Top-level round trips of the two-reader build through the channel generator

TDMR_TESTS := rt_tdmr_write_read rt_tdmr_switch rt_tdmr_reset rt_tdmr_gain rt_tdmr_combine \
	rt_tdmr_erase rt_tdmr_adapt rt_tdmr_servo rt_tdmr_gate_short_pair rt_tdmr_gate_short_sector \
	rt_tdmr_gate_short_gap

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

# Timing variants of the gain search. Each reads the samples of every grid point above again,
# with row 0 from dv/gen/rt_rows.py (READER_DELAY 1.25 samples, the generator's other fields) and
# the variant's timing options: TWO for the runs of two readers, ONE for the run of reader 0 alone.
# Besides statuses and LDPC iterations it counts the line detector's bit errors against the
# written sector, and a failed sector with more than 5,000 of them counts as slipped. The choice
# takes the rule of tdmr-gain-search on the variant's own results, and no test uses it.
#   plain: the earlier gains of the search (12 and 20, no mantissa), reader 0 driving timing
#   reader0: the gains recommended below a ratio of 1.35 before the acquisition gains (12, 3, 20,
#   3), reader 0 driving timing
#   both: both readers driving timing, with those gains one step higher (13, 3, 21, 3) for the
#   runs of two readers and the reader 0 gains for the run of one
#   reader0-acq: the zone description's tracking and acquisition gains below a ratio of 1.35,
#   reader 0 driving timing
#   both-acq: both readers driving timing, with KP, KI, KP_ACQ and KI_ACQ of those gains one step
#   higher for the runs of two readers, and the reader0-acq row for the run of one
TDMR_VARIANTS := plain reader0 both reader0-acq both-acq
TDMR_VARIANT_TWO_plain :=
TDMR_VARIANT_ONE_plain :=
TDMR_VARIANT_TWO_reader0 := --timing-gains 12 3 20 3
TDMR_VARIANT_ONE_reader0 := --timing-gains 12 3 20 3
TDMR_VARIANT_TWO_both := --both-readers --timing-gains 13 3 21 3
TDMR_VARIANT_ONE_both := --timing-gains 12 3 20 3
TDMR_VARIANT_TWO_reader0-acq := --timing-gains 12 1 21 3 --acq-gains 12 3 19 3 16
TDMR_VARIANT_ONE_reader0-acq := --timing-gains 12 1 21 3 --acq-gains 12 3 19 3 16
TDMR_VARIANT_TWO_both-acq := --both-readers --timing-gains 13 1 22 3 --acq-gains 13 3 20 3 16
TDMR_VARIANT_ONE_both-acq := --timing-gains 12 1 21 3 --acq-gains 12 3 19 3 16
TDMR_SLIP_ERRORS := 5000

# Rows of one variant and SNR: the joint set (2) and reader 0's set (9) for two readers, and
# reader 0's set (10) for one
define tdmr_variant_rows
$(TDMR_SEARCH)_$(1)/fit_$(2)/rows.txt: $(TDMR_SEARCH)/fit_$(2)/rows.txt dv/gen/rt_rows.py dv/mk/tdmr.mk
	@mkdir -p $$(dir $$@)
	$(PYTHON) dv/gen/rt_rows.py --set 2 --ratio $(TDMR_SEARCH_RATIO) --seed 0x4A1E --reader-delay 1.25 \
	  $(TDMR_VARIANT_TWO_$(1)) --eq $(TDMR_SEARCH)/fit_$(2)/eq.txt --out $$(dir $$@)rows2.txt
	$(PYTHON) dv/gen/rt_rows.py --set 9 --ratio $(TDMR_SEARCH_RATIO) --seed 0x4A1E --reader-delay 1.25 \
	  $(TDMR_VARIANT_TWO_$(1)) --eq $(TDMR_SEARCH)/fit_$(2)/eq_alone.txt --out $$(dir $$@)rows9.txt
	$(PYTHON) dv/gen/rt_rows.py --set 10 --ratio $(TDMR_SEARCH_RATIO) --seed 0x4A1E --reader-delay 1.25 \
	  $(TDMR_VARIANT_ONE_$(1)) --eq $(TDMR_SEARCH)/fit_$(2)/eq_alone.txt --out $$(dir $$@)rows10.txt
	cat $$(dir $$@)rows2.txt $$(dir $$@)rows9.txt $$(dir $$@)rows10.txt > $$@
endef

# One point of a variant: variant, SNR, seed. The samples are those of the point in tdmr-gain-search,
# which is an order-only prerequisite, so that a new build of the model reads them again.
define tdmr_variant_point
$(TDMR_SEARCH)_$(1)/$(2)_$(3)/result.txt: $(TDMR_SEARCH)_$(1)/fit_$(2)/rows.txt $(TDMR_SEARCH_BIN)/read_chain \
	  dv/gen/line_errors.py | $(TDMR_SEARCH)/$(2)_$(3)/result.txt
	@mkdir -p $$(dir $$@)
	@set -e; samples=$(TDMR_SEARCH)/$(2)_$(3)/gain.samples; \
	set -- $$$$(sed -n 's/^# cycles [0-9]* readers 2 gate \([0-9]*\) stop \([0-9]*\)$$$$/\1 \2/p' $$$$samples); \
	test -n "$$$$2" || { echo "tdmr-gain-search-$(1): no gate line in $$$$samples"; exit 1; }; \
	first=$$$$1; last=$$$$(($$$$2 + 23)); \
	printf 'snr %s seed %s' $(2) $(3) > $$@.tmp; \
	for run in "2 2 both" "2 9 alone2" "1 10 alone1"; do \
	  set -- $$$$run; \
	  rm -f $$(dir $$@)$$$$3_0.llr; \
	  $(TDMR_SEARCH_BIN)/read_chain --readers $$$$1 --code dv/tests/cases/codes code_23x152 \
	    --rows $(TDMR_SEARCH)_$(1)/fit_$(2)/rows.txt --samples $$$$samples --gate $$$$first $$$$last $$$$2 0x6A11 \
	    --reset-lead $(TDMR_SEARCH_LEAD) --llr-out $$(dir $$@)$$$$3_ > $$(dir $$@)$$$$3.model; \
	  errors=$$$$($(PYTHON) dv/gen/line_errors.py --bits $(TDMR_SEARCH)/gain.bits --header 224 \
	    --llr $$(dir $$@)$$$$3_0.llr --parity-rows 23 | sed -n 's/^errors //p'); \
	  outcome=$$$$(awk '/^gate 0 /{print $$$$6, $$$$8}' $$(dir $$@)$$$$3.model); \
	  test -n "$$$$errors" && test -n "$$$$outcome" || { echo "tdmr-gain-search-$(1): $$$$3 run of $(2) dB seed $(3) unparsed"; exit 1; }; \
	  printf ' %s %s %s' $$$$3 "$$$$outcome" $$$$errors >> $$@.tmp; \
	done; echo >> $$@.tmp; mv $$@.tmp $$@
endef

$(foreach v,$(TDMR_VARIANTS),$(foreach snr,$(TDMR_SEARCH_SNRS),$(eval $(call tdmr_variant_rows,$(v),$(snr)))))
$(foreach v,$(TDMR_VARIANTS),$(foreach snr,$(TDMR_SEARCH_SNRS),$(foreach seed,$(TDMR_SEARCH_SEEDS),\
	$(eval $(call tdmr_variant_point,$(v),$(snr),$(seed))))))

# Every point of a variant, the failures and slips of each run, and the choice by the rule above
define tdmr_variant
.PHONY: tdmr-gain-search-$(1)
tdmr-gain-search-$(1): $(foreach snr,$(TDMR_SEARCH_SNRS),$(foreach seed,$(TDMR_SEARCH_SEEDS),$(TDMR_SEARCH)_$(1)/$(snr)_$(seed)/result.txt))
	@cat $$^ > $(TDMR_SEARCH)_$(1)/results.txt
	@cat $(TDMR_SEARCH)_$(1)/results.txt
	@awk -v name=$(1) -v slip=$(TDMR_SLIP_ERRORS) '{points++; \
	    for (f = 5; f <= 13; f += 4) { \
	      if ($$$$(f + 1) != 0) failed[$$$$f]++; \
	      if ($$$$(f + 1) != 0 && $$$$(f + 3) > slip) slipped[$$$$f]++; \
	      if ($$$$(f + 3) < 0) nosync[$$$$f]++; } \
	    if (!chosen && $$$$6 == 0 && $$$$7 <= 5 && $$$$10 == 1 && $$$$14 == 1) chosen = "snr " $$$$2 " seed " $$$$4} \
	  END {split("both alone2 alone1", runs, " "); \
	    for (r = 1; r <= 3; r++) printf "tdmr-gain-search-%s: %s failed %d of %d, slipped %d, no codeword %d\n", \
	      name, runs[r], failed[runs[r]], points, slipped[runs[r]], nosync[runs[r]]; \
	    if (chosen) print "tdmr-gain-search-" name ": the rule would choose " chosen; \
	    else print "tdmr-gain-search-" name ": no point of the grid qualifies"}' $(TDMR_SEARCH)_$(1)/results.txt
endef

$(foreach v,$(TDMR_VARIANTS),$(eval $(call tdmr_variant,$(v))))
