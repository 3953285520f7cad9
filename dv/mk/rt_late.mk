# Read gates held open well past the pad with equalizer adaptation on, checked against the model

# Gates alternating between the fitted set 0 and the mistuned set 1, fastest zone with global
# iterations at the design SNR, and 600 extra words between sectors to leave room for the long gates
LATE_TESTS := rt_eq_late_close rt_eq_late_close_edge
LATE_SNR := $(DESIGN_SNR)
LATE_SET0 := $(RTA_BACK) $(RTA_ZONE_GLOBAL) $(RTA_STEPS)
LATE_SET1 := $(RTA_BACK) $(RTA_ZONE_GLOBAL) $(RTA_STEPS) $(RTA_MISTUNED)

# Hold gate k high over BASE + (STEP k mod SPAN) words after the pad's last word. dv/gen/rt_run.py
# already holds it over 24 such words.
LATE_HOLD = awk $(LATE_HOLD_ARGS) \
	'/^\#/ {print; next} {printf "%d %d %d %s\n", $$1, $$2 - 24 + base + (step * k++) % span, $$3, $$4}'

# Every gate still open at its capture request, 200 to 400 words past the pad
$(BUILD)/rt_eq_late_close/expect.txt: LATE_RUN := --sectors 12 --seed 5500 --tag 0x5500
$(BUILD)/rt_eq_late_close/expect.txt: LATE_HOLD_ARGS := -v base=200 -v step=73 -v span=201

# Gates held 126 to 137 words past the pad, twice over, so that the close event comes from eight
# cycles before to four cycles after the request, in its cycle and in the cycles next to it
$(BUILD)/rt_eq_late_close_edge/expect.txt: LATE_RUN := --sectors 24 --seed 5600 --tag 0x5600
$(BUILD)/rt_eq_late_close_edge/expect.txt: LATE_HOLD_ARGS := -v base=126 -v step=1 -v span=12

$(foreach t,$(LATE_TESTS),$(BUILD)/$(t)/expect.txt): $(MTOP_TOOLS) dv/mk/rt_late.mk dv/mk/rt_adapt.mk \
  dv/mk/model_top.mk
	@mkdir -p $(@D)
	$(PYTHON) dv/gen/rt_eq_fit.py --snr $(LATE_SNR) --out $(@D)/eq.txt
	$(PYTHON) dv/gen/rt_run.py --bin $(MTOP_BIN) --snr $(LATE_SNR) $(LATE_RUN) --gap 600 --sets 0,1 \
	  --out $(@D)/run > $(@D)/run.log
	mv $(@D)/run.gates $(@D)/run_pad.gates
	$(LATE_HOLD) $(@D)/run_pad.gates > $(@D)/run.gates
	$(PYTHON) dv/gen/rt_rows.py --set 0 $(LATE_SET0) --eq $(@D)/eq.txt --out $(@D)/rows0.txt
	$(PYTHON) dv/gen/rt_rows.py --set 1 $(LATE_SET1) --eq $(@D)/eq.txt --out $(@D)/rows1.txt
	cat $(@D)/rows0.txt $(@D)/rows1.txt > $(@D)/rows.txt
	$(MTOP_BIN)/read_chain --code dv/tests/cases/codes code_23x152 --rows $(@D)/rows.txt \
	  --samples $(@D)/run.samples --gates $(@D)/run.gates --backend 8 2 2 \
	  --reset-lead $(MTOP_RUN_LEAD) --adapt 1 1 > $@.tmp
	@mv $@.tmp $@
	@grep '^read_chain' $@ | tail -n 2

define late_test
$(eval $(call toptest,$(1),sr,+root=$(CURDIR) +python=$(PYTHON) +snr=$(LATE_SNR) \
	+outdir=$(abspath $(BUILD)/$(1)) +eq=$(abspath $(BUILD)/$(1)/eq.txt) +model=$(abspath $(BUILD)/$(1)) \
	+run_lead=$(MTOP_RUN_LEAD)))
build-$(1): $(BUILD)/$(1)/expect.txt
endef

$(foreach t,$(LATE_TESTS),$(eval $(call late_test,$(t))))
