# Read gates held open well past the pad with equalizer adaptation on, checked against the model

# Gates alternating between the fitted set 0 and the mistuned set 1, fastest zone with global
# iterations at the design SNR, and 600 extra words between sectors to leave room for the long gates
LATE_DIR := $(BUILD)/rt_eq_late_close
LATE_SNR := $(DESIGN_SNR)
LATE_RUN := --sectors 12 --seed 5500 --tag 0x5500 --gap 600 --sets 0,1
LATE_SET0 := $(RTA_BACK) $(RTA_ZONE_GLOBAL) $(RTA_STEPS)
LATE_SET1 := $(RTA_BACK) $(RTA_ZONE_GLOBAL) $(RTA_STEPS) $(RTA_MISTUNED)

# Hold gate k high over 200 + (73 k mod 201) words after the pad's last word. dv/gen/rt_run.py
# already holds it over 24 such words.
LATE_HOLD = awk '/^\#/ {print; next} {printf "%d %d %d %s\n", $$1, $$2 + 176 + (73 * k++) % 201, $$3, $$4}'

$(LATE_DIR)/expect.txt: $(MTOP_TOOLS) dv/mk/rt_late.mk dv/mk/rt_adapt.mk dv/mk/model_top.mk
	@mkdir -p $(LATE_DIR)
	$(PYTHON) dv/gen/rt_eq_fit.py --snr $(LATE_SNR) --out $(LATE_DIR)/eq.txt
	$(PYTHON) dv/gen/rt_run.py --bin $(MTOP_BIN) --snr $(LATE_SNR) $(LATE_RUN) --out $(LATE_DIR)/run \
	  > $(LATE_DIR)/run.log
	mv $(LATE_DIR)/run.gates $(LATE_DIR)/run_pad.gates
	$(LATE_HOLD) $(LATE_DIR)/run_pad.gates > $(LATE_DIR)/run.gates
	$(PYTHON) dv/gen/rt_rows.py --set 0 $(LATE_SET0) --eq $(LATE_DIR)/eq.txt --out $(LATE_DIR)/rows0.txt
	$(PYTHON) dv/gen/rt_rows.py --set 1 $(LATE_SET1) --eq $(LATE_DIR)/eq.txt --out $(LATE_DIR)/rows1.txt
	cat $(LATE_DIR)/rows0.txt $(LATE_DIR)/rows1.txt > $(LATE_DIR)/rows.txt
	$(MTOP_BIN)/read_chain --code dv/tests/cases/codes code_23x152 --rows $(LATE_DIR)/rows.txt \
	  --samples $(LATE_DIR)/run.samples --gates $(LATE_DIR)/run.gates --backend 8 2 2 \
	  --reset-lead $(MTOP_RUN_LEAD) --adapt 1 1 > $@.tmp
	@mv $@.tmp $@
	@grep '^read_chain' $@ | tail -n 2

$(eval $(call toptest,rt_eq_late_close,sr,+root=$(CURDIR) +python=$(PYTHON) +snr=$(LATE_SNR) \
	+outdir=$(abspath $(LATE_DIR)) +eq=$(abspath $(LATE_DIR)/eq.txt) +model=$(abspath $(LATE_DIR)) \
	+run_lead=$(MTOP_RUN_LEAD)))
build-rt_eq_late_close: $(LATE_DIR)/expect.txt
