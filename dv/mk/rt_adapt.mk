# Top-level adaptation tests: write-back, restore, software writes and a zone switch

$(eval $(call rt_test,rt_adapt_rules))
$(eval $(call rt_test,rt_adapt_switch))

# Adaptation runs checked against the model, sector by sector. ADAPT_CTRL is 0 for the first gate,
# whose equalizer history is unknown, and enables both units from the second gate on.
RTA_STEPS := --lms 9 9 127 127 --det-adapt 10 10
RTA_MISTUNED := --tap-scale 0.7 --target-offset -16 16
RTA_BACK := --ratio 1.02 --seed 0x1D2C

# From mistuned taps and target and flat predictors and biases, with time between gates to read
# the working copy
RTA_SNR_rt_adapt_converge := 21
RTA_RUN_rt_adapt_converge := --sectors 8 --seed 5100 --tag 0x5100 --gap 1500 --sets 0
RTA_SET0_rt_adapt_converge := $(RTA_BACK) $(RTA_STEPS) $(RTA_MISTUNED)
RTA_SET1_rt_adapt_converge := $(RTA_BACK) $(RTA_STEPS)

# Back-to-back gates alternating between a fitted and a mistuned set, fastest zone with global
# iterations
RTA_SNR_rt_adapt_global := 20
RTA_RUN_rt_adapt_global := --sectors 12 --seed 5300 --tag 0x5300 --sets 0,1
RTA_ZONE_GLOBAL := --budget 9902 --sector-time 4951 --commit-time 600 --global-cost 7300 \
	--iter-limit 4 --global-limit 2
RTA_SET0_rt_adapt_global := $(RTA_BACK) $(RTA_ZONE_GLOBAL) $(RTA_STEPS)
RTA_SET1_rt_adapt_global := $(RTA_BACK) $(RTA_ZONE_GLOBAL) $(RTA_STEPS) $(RTA_MISTUNED)

define rt_adapt_run
$(BUILD)/$(1)/expect.txt: $(MTOP_TOOLS) dv/mk/rt_adapt.mk
	@mkdir -p $(BUILD)/$(1)
	$(PYTHON) dv/gen/rt_eq_fit.py --snr $(RTA_SNR_$(1)) --out $(BUILD)/$(1)/eq.txt
	$(PYTHON) dv/gen/rt_run.py --bin $(MTOP_BIN) --snr $(RTA_SNR_$(1)) $(RTA_RUN_$(1)) \
	  --out $(BUILD)/$(1)/run > $(BUILD)/$(1)/run.log
	$(PYTHON) dv/gen/rt_rows.py --set 0 $(RTA_SET0_$(1)) --eq $(BUILD)/$(1)/eq.txt --out $(BUILD)/$(1)/rows0.txt
	$(PYTHON) dv/gen/rt_rows.py --set 1 $(RTA_SET1_$(1)) --eq $(BUILD)/$(1)/eq.txt --out $(BUILD)/$(1)/rows1.txt
	cat $(BUILD)/$(1)/rows0.txt $(BUILD)/$(1)/rows1.txt > $(BUILD)/$(1)/rows.txt
	$(MTOP_BIN)/read_chain --code dv/tests/cases/codes code_23x152 --rows $(BUILD)/$(1)/rows.txt \
	  --samples $(BUILD)/$(1)/run.samples --gates $(BUILD)/$(1)/run.gates --backend 8 2 2 \
	  --reset-lead $(MTOP_RUN_LEAD) --adapt 3 1 > $$@.tmp
	@mv $$@.tmp $$@
	@grep -v '^wb' $$@ | tail -n 2
$(eval $(call toptest,$(1),sr,+root=$(CURDIR) +python=$(PYTHON) +snr=$(RTA_SNR_$(1)) \
	+outdir=$(abspath $(BUILD)/$(1)) +eq=$(abspath $(BUILD)/$(1)/eq.txt) +model=$(abspath $(BUILD)/$(1)) \
	+run_lead=$(MTOP_RUN_LEAD)))
build-$(1): $(BUILD)/$(1)/expect.txt
endef

$(eval $(call rt_adapt_run,rt_adapt_converge))
$(eval $(call rt_adapt_run,rt_adapt_global))
