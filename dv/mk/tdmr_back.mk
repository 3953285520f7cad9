# Two-reader back-end runs and recovery, and detector weight adaptation, at the top

# Two runs of back-to-back sectors at the fastest zone on two engines, each compared with
# read_chain --readers 2: the channel of TDMR_CHANNEL with reader 1 lagging by 0.75 samples, at an
# SNR where the model funds global iterations for part of the run, and a channel of small offsets
# at the SNR and first seed that tdmr-rescue-search below chose, where the model rescues a sector
# with a global iteration
TDMR_BACK_SECTORS := 12
TDMR_BACK_SEED := 6100
TDMR_BACK_DELAY := 0.75
TDMR_BACK_CHANNEL := --cross,0.15,-0.15,--iti,0.05
TDMR_BACK_SNR := 22
TDMR_RESCUE_CHANNEL := --cross,0.05,-0.05,--iti,0
TDMR_RESCUE_SNR := 17
TDMR_RESCUE_SEED := 6100

# Timing recovery on both readers with KP 13 and KI 21, no mantissa and no acquisition gains, which
# is the loop of the plain gains 12 and 20 on one reader
TDMR_BACK_TIMING := --both-readers --timing-gains 13 0 21 0

# Folder, SNR, channel, first seed, more prerequisites of the rendering. The fit and the rendering
# are kept apart from the model run, and the write path tool is an order-only prerequisite, so that
# a new build of the model reads the same samples again.
define tdmr_back_run
$(1)/run.samples: dv/gen/rt_run.py dv/gen/channel.py dv/gen/tdmr_eq_fit.py $(5) | $(MTOP_BIN)/wpath_vectors
	@mkdir -p $(1)
	$(PYTHON) dv/gen/tdmr_eq_fit.py --snr $(2) $(subst $(comma), ,$(3)) --out $(1)/eq.txt > $(1)/fit.log
	$(PYTHON) dv/gen/rt_run.py --bin $(MTOP_BIN) --sectors $(TDMR_BACK_SECTORS) --snr $(2) \
	  --seed $(or $(4),$(TDMR_BACK_SEED)) --tag 0x6100 --readers 2 --channel=$(3),--reader-delay,$(TDMR_BACK_DELAY) \
	  --out $(1)/run > $(1)/run.log

$(1)/expect.txt: $(1)/run.samples $(MTOP_BIN)/read_chain dv/gen/rt_rows.py dv/mk/tdmr_back.mk
	$(PYTHON) dv/gen/rt_rows.py --set 0 $(MTOP_ZONE) --eq $(1)/eq.txt --iter-limit 4 --global-limit 2 \
	  --reader-delay $(TDMR_BACK_DELAY) $(TDMR_BACK_TIMING) --out $(1)/rows.txt
	$(MTOP_BIN)/read_chain --readers 2 --code dv/tests/cases/codes code_23x152 --rows $(1)/rows.txt \
	  --samples $(1)/run.samples --gates $(1)/run.gates --backend 8 2 2 --reset-lead $(MTOP_RUN_LEAD) \
	  > $$@.tmp
	@mv $$@.tmp $$@
	@tail -n 2 $$@
endef

TDMR_BACK_DIR := $(BUILD)/rt_tdmr_back_global
$(eval $(call tdmr_back_run,$(TDMR_BACK_DIR),$(TDMR_BACK_SNR),$(TDMR_BACK_CHANNEL),,dv/mk/tdmr_back.mk))
$(eval $(call tdmr_back_run,$(TDMR_BACK_DIR)/rescue,$(TDMR_RESCUE_SNR),$(TDMR_RESCUE_CHANNEL),$(TDMR_RESCUE_SEED),dv/mk/tdmr_back.mk))

$(eval $(call toptest,rt_tdmr_back_global,tdmr,+root=$(CURDIR) +python=$(PYTHON) +snr=$(TDMR_BACK_SNR) \
	+outdir=$(abspath $(TDMR_BACK_DIR)) +eq=$(abspath $(TDMR_BACK_DIR)/eq.txt) \
	+model=$(abspath $(TDMR_BACK_DIR)) +model_rescue=$(abspath $(TDMR_BACK_DIR)/rescue) \
	+run_lead=$(MTOP_RUN_LEAD) +tdmr_channel=$(TDMR_BACK_CHANNEL)))
build-rt_tdmr_back_global: $(TDMR_BACK_DIR)/expect.txt $(TDMR_BACK_DIR)/rescue/expect.txt

# Rescue case search, on the model alone, with the rule written before it first ran. Every point
# is the rescue run as the test makes it (12 sectors, offsets of +0.05 and -0.05 pitch, no side
# reading, reader 1 lagging by 0.75 samples, the joint fit at the point's SNR, the zone above and
# TDMR_BACK_TIMING) at one SNR and first seed. A point qualifies when some sector does not converge
# in its first pass and is committed OK after a global iteration. The points are taken from the
# highest SNR down, and at one SNR from the lowest seed up, and the first that qualifies is chosen.
TDMR_RESCUE_SNRS := 18 17.5 17 16.5 16
TDMR_RESCUE_SEEDS := 6100 6200 6300
TDMR_RESCUE_SEARCH := $(BUILD)/tdmr_rescue_search

define tdmr_rescue_point
$(eval $(call tdmr_back_run,$(TDMR_RESCUE_SEARCH)/$(1)_$(2),$(1),$(TDMR_RESCUE_CHANNEL),$(2)))
$(TDMR_RESCUE_SEARCH)/$(1)_$(2)/result.txt: $(TDMR_RESCUE_SEARCH)/$(1)_$(2)/expect.txt
	@awk -v snr=$(1) -v seed=$(2) '/^gate / {for (i = 1; i < NF; i++) v[$$$$i] = $$$$(i + 1); gates++; \
	    if (v["status"] == 0) ok++; \
	    if (v["first_converged"] == 0) first_failed++; \
	    if (v["first_converged"] == 0 && v["globals"] > 0 && v["status"] == 0) rescued++} \
	  /^read_chain: back end/ {for (i = 1; i < NF; i++) if ($$$$(i + 1) == "forced,") forced = $$$$i} \
	  END {if (gates == 0 || forced == "") {print "unparsed"; exit 1} \
	    printf "snr %s seed %s gates %d ok %d first_failed %d rescued %d forced %d\n", \
	      snr, seed, gates, ok, first_failed, rescued, forced}' $$< > $$@.tmp
	@mv $$@.tmp $$@
endef

$(foreach snr,$(TDMR_RESCUE_SNRS),$(foreach seed,$(TDMR_RESCUE_SEEDS),\
	$(eval $(call tdmr_rescue_point,$(snr),$(seed)))))

.PHONY: tdmr-rescue-search
tdmr-rescue-search: $(foreach snr,$(TDMR_RESCUE_SNRS),$(foreach seed,$(TDMR_RESCUE_SEEDS),$(TDMR_RESCUE_SEARCH)/$(snr)_$(seed)/result.txt))
	@cat $^ > $(TDMR_RESCUE_SEARCH)/results.txt
	@cat $(TDMR_RESCUE_SEARCH)/results.txt
	@awk '$$12 > 0 {print "tdmr-rescue-search: chosen snr " $$2 " seed " $$4; found = 1; exit} \
	  END {if (!found) {print "tdmr-rescue-search: FAIL no point of the grid qualifies"; exit 1}}' \
	  $(TDMR_RESCUE_SEARCH)/results.txt

# Recovery on the two-reader build: the starved sector of the recovery tests, read by both readers
# with timing recovery on both. The gains are those the zone description recommends from a ratio of
# 1.35, with KP, KI, KP_ACQ and KI_ACQ one step higher for two readers, in the order KP, KP_FRAC,
# KI, KI_FRAC, KP_ACQ, KP_ACQ_FRAC, KI_ACQ, KI_ACQ_FRAC, ACQ_LEN.
TDMR_REC_SNR := 27
TDMR_REC_SEED := 7301
TDMR_REC_GAINS := 13,2,21,2,12,2,20,3,32

# Re-decode case search, on the model alone, with the rule written before it first ran. Every point
# is the test's starved sector (set 3, ratio 1.5, scrambler 0x1D2C, payload seed
# 0x52D700EC0DE00001, reader 1 lagging by 1.25 samples, the channel of TDMR_BACK_CHANNEL) at one SNR
# and channel seed, with the joint and reader 0 fits at that SNR, row 0 of TDMR_REC_TIMING, a line
# decode of one LDPC iteration and the test's three jobs of 20 iterations. A point qualifies when
# the line decode fails and all three jobs (both readers, reader 1 alone, reader 0 alone) end OK.
# The points are taken from the lowest SNR up, and at one SNR from the lowest seed up, and the
# first that qualifies is chosen. The grid starts at the case the test held before.
TDMR_REC_TIMING := --both-readers --timing-gains $(wordlist 1,4,$(subst $(comma), ,$(TDMR_REC_GAINS))) \
	--acq-gains $(wordlist 5,9,$(subst $(comma), ,$(TDMR_REC_GAINS)))
TDMR_REC_SNRS := 27 28 29 30
TDMR_REC_SEEDS := 7301 7302 7303 7304 7305 7306
TDMR_REC_SEARCH := $(BUILD)/tdmr_rec_search
TDMR_REC_LEAD := 30000

# The starved sector, from the write path model
$(TDMR_REC_SEARCH)/starved.bits: | $(TDMR_SEARCH_BIN)/wpath_vectors
	@mkdir -p $(dir $@)
	$(TDMR_SEARCH_BIN)/wpath_vectors dv/tests/cases/codes code_23x152 0x600000 200 24 \
	  0x6D9C37 0 0 0 32 0xC3A5 0 0x1D2C 0x52D700EC0DE00001 $(TDMR_REC_SEARCH)/starved > /dev/null
	grep -v '^//' $(TDMR_REC_SEARCH)/starved_pins.txt | awk '{print $$2, $$3}' > $@

# Fits, rows and jobs of one SNR
$(TDMR_REC_SEARCH)/fit_%/rows.txt: dv/gen/tdmr_eq_fit.py dv/gen/rt_rows.py dv/gen/tdmr_rec_jobs.py dv/gen/channel.py dv/mk/tdmr_back.mk
	@mkdir -p $(dir $@)
	$(PYTHON) dv/gen/tdmr_eq_fit.py --snr $* $(subst $(comma), ,$(TDMR_BACK_CHANNEL)) --out $(dir $@)eq.txt > $(dir $@)fit.log
	$(PYTHON) dv/gen/tdmr_eq_fit.py --snr $* $(subst $(comma), ,$(TDMR_BACK_CHANNEL)) --alone --out $(dir $@)eq_alone.txt >> $(dir $@)fit.log
	$(PYTHON) dv/gen/tdmr_rec_jobs.py --eq-alone $(dir $@)eq_alone.txt --out $(dir $@)jobs.txt
	$(PYTHON) dv/gen/rt_rows.py --set 3 --ratio 1.5 --seed 0x1D2C --iter-limit 1 --reader-delay 1.25 \
	  $(TDMR_REC_TIMING) --eq $(dir $@)eq.txt --out $@

# One point: SNR_SEED. The rendering is kept apart from the model run.
define tdmr_rec_point
$(TDMR_REC_SEARCH)/$(1)_$(2)/starved.samples: $(TDMR_REC_SEARCH)/starved.bits dv/gen/channel.py
	@mkdir -p $$(dir $$@)
	$(PYTHON) dv/gen/channel.py --bits-file $(TDMR_REC_SEARCH)/starved.bits --readers 2 \
	  $(subst $(comma), ,$(TDMR_BACK_CHANNEL)) --ratio 1.5 --reader-delay 1.25 --seed $(2) --tail 200 \
	  --snr $(1) --out $$(dir $$@)starved > $$(dir $$@)gen.log

$(TDMR_REC_SEARCH)/$(1)_$(2)/result.txt: $(TDMR_REC_SEARCH)/$(1)_$(2)/starved.samples $(TDMR_REC_SEARCH)/fit_$(1)/rows.txt \
	  $(TDMR_SEARCH_BIN)/read_chain
	@set -e; set -- $$$$(sed -n 's/^# cycles [0-9]* readers 2 gate \([0-9]*\) stop \([0-9]*\)$$$$/\1 \2/p' $$<); \
	test -n "$$$$2" || { echo "tdmr-rec-search: no gate line in $$<"; exit 1; }; \
	$(TDMR_SEARCH_BIN)/read_chain --readers 2 --code dv/tests/cases/codes code_23x152 \
	  --rows $(TDMR_REC_SEARCH)/fit_$(1)/rows.txt --samples $$< \
	  --gate $$$$1 $$$$(($$$$2 + 23)) 3 0xEC01 --rec-jobs $(TDMR_REC_SEARCH)/fit_$(1)/jobs.txt $$(dir $$@)job \
	  --reset-lead $(TDMR_REC_LEAD) > $$(dir $$@)model.txt
	@awk -v snr=$(1) -v seed=$(2) '/^gate 0 / {line = $$$$6; iterations = $$$$8} \
	  /^rec job / {status[$$$$3] = $$$$7; iters[$$$$3] = $$$$9; jobs++} \
	  END {if (line == "" || jobs != 3) {print "unparsed"; exit 1} \
	    printf "snr %s seed %s line %s %s both %s %s reader1 %s %s reader0 %s %s\n", snr, seed, line, \
	      iterations, status[0], iters[0], status[1], iters[1], status[2], iters[2]}' \
	  $$(dir $$@)model.txt > $$@.tmp
	@mv $$@.tmp $$@
endef

$(foreach snr,$(TDMR_REC_SNRS),$(foreach seed,$(TDMR_REC_SEEDS),$(eval $(call tdmr_rec_point,$(snr),$(seed)))))

.PHONY: tdmr-rec-search
tdmr-rec-search: $(foreach snr,$(TDMR_REC_SNRS),$(foreach seed,$(TDMR_REC_SEEDS),$(TDMR_REC_SEARCH)/$(snr)_$(seed)/result.txt))
	@cat $^ > $(TDMR_REC_SEARCH)/results.txt
	@cat $(TDMR_REC_SEARCH)/results.txt
	@awk '$$6 != 0 && $$9 == 0 && $$12 == 0 && $$15 == 0 {print "tdmr-rec-search: chosen snr " $$2 " seed " $$4; \
	    found = 1; exit} \
	  END {if (!found) {print "tdmr-rec-search: FAIL no point of the grid qualifies"; exit 1}}' \
	  $(TDMR_REC_SEARCH)/results.txt

$(eval $(call toptest,rt_tdmr_rec_redecode,tdmr,+root=$(CURDIR) +python=$(PYTHON) +snr=$(TDMR_REC_SNR) \
	+outdir=$(abspath $(BUILD)/rt_tdmr_rec_redecode) \
	+eq=$(abspath $(BUILD)/rt_tdmr_rec_redecode/tdmr_eq.txt) \
	+eq_alone=$(abspath $(BUILD)/rt_tdmr_rec_redecode/tdmr_eq_alone.txt) \
	+tdmr_channel=$(TDMR_BACK_CHANNEL) +rec_gains=$(TDMR_REC_GAINS) +rec_seed=$(TDMR_REC_SEED) \
	+model_bin=$(abspath $(BUILD))/model/bin))

$(BUILD)/rt_tdmr_rec_redecode/tdmr_eq.txt: dv/gen/tdmr_eq_fit.py dv/gen/channel.py dv/mk/tdmr_back.mk
	@mkdir -p $(dir $@)
	$(PYTHON) dv/gen/tdmr_eq_fit.py --snr $(TDMR_REC_SNR) $(subst $(comma), ,$(TDMR_BACK_CHANNEL)) --out $@

$(BUILD)/rt_tdmr_rec_redecode/tdmr_eq_alone.txt: dv/gen/tdmr_eq_fit.py dv/gen/channel.py dv/mk/tdmr_back.mk
	@mkdir -p $(dir $@)
	$(PYTHON) dv/gen/tdmr_eq_fit.py --snr $(TDMR_REC_SNR) $(subst $(comma), ,$(TDMR_BACK_CHANNEL)) --alone --out $@

build-rt_tdmr_rec_redecode: $(BUILD)/rt_tdmr_rec_redecode/tdmr_eq.txt \
	$(BUILD)/rt_tdmr_rec_redecode/tdmr_eq_alone.txt $(BUILD)/model/bin/read_chain

# Weight and offset adaptation on the SR build, with both adaptive units on from the second gate
RTW_SNR := 21
RTW_STEPS := --lms 9 9 127 127 --det-adapt 10 10 --weight-adapt 12
RTW_RUN := --sectors 8 --seed 5500 --tag 0x5500 --gap 1500 --set 0

$(BUILD)/rt_weight_adapt/expect.txt: $(MTOP_TOOLS) dv/mk/tdmr_back.mk
	@mkdir -p $(BUILD)/rt_weight_adapt
	$(PYTHON) dv/gen/rt_eq_fit.py --snr $(RTW_SNR) --out $(BUILD)/rt_weight_adapt/eq.txt
	$(PYTHON) dv/gen/rt_run.py --bin $(MTOP_BIN) --snr $(RTW_SNR) $(RTW_RUN) \
	  --out $(BUILD)/rt_weight_adapt/run > $(BUILD)/rt_weight_adapt/run.log
	$(PYTHON) dv/gen/rt_rows.py --set 0 $(RTA_BACK) $(RTW_STEPS) --eq $(BUILD)/rt_weight_adapt/eq.txt \
	  --out $(BUILD)/rt_weight_adapt/rows.txt
	$(MTOP_BIN)/read_chain --code dv/tests/cases/codes code_23x152 --rows $(BUILD)/rt_weight_adapt/rows.txt \
	  --samples $(BUILD)/rt_weight_adapt/run.samples --gates $(BUILD)/rt_weight_adapt/run.gates \
	  --backend 8 2 2 --reset-lead $(MTOP_RUN_LEAD) --adapt 3 1 > $@.tmp
	@mv $@.tmp $@
	@grep -v '^wb' $@ | tail -n 2

$(eval $(call toptest,rt_weight_adapt,sr,+root=$(CURDIR) +python=$(PYTHON) +snr=$(RTW_SNR) \
	+outdir=$(abspath $(BUILD)/rt_weight_adapt) +eq=$(abspath $(BUILD)/rt_weight_adapt/eq.txt) \
	+model=$(abspath $(BUILD)/rt_weight_adapt) +run_lead=$(MTOP_RUN_LEAD)))
build-rt_weight_adapt: $(BUILD)/rt_weight_adapt/expect.txt
