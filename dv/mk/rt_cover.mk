# Top-level runs for the functional coverage bins that no other test reaches

# Round trips over the ratio bands with the offset sign that rt_offset leaves out, and a preamble-only
# gate read under a held read stream
$(eval $(call rt_test,rt_ratio_bands))
$(eval $(call rt_test,rt_nosync_held))

# Servo frame at an offset of 0.7 track, where PES is negative and QPES positive
RT_SERVO_OFFSET := 0.7
$(eval $(call toptest,rt_servo_offset,sr,\
	+root=$(CURDIR) +python=$(PYTHON) +snr=$(RT_SNR) +outdir=$(abspath $(BUILD)/rt_servo_offset) \
	+eq=$(abspath $(BUILD)/rt_servo_offset/rt_eq.txt) $(RT_MODEL_STATUS) +model_bin=$(abspath $(BUILD))/model/bin \
	+servo_offset=$(RT_SERVO_OFFSET)))
build-rt_servo_offset: $(BUILD)/rt_servo_offset/rt_eq.txt $(BUILD)/model/bin/read_chain \
	$(BUILD)/model/bin/servo_chain_vectors

# Servo gates rising under an open read gate and an open write gate
$(eval $(call toptest,top_gate_servo,sr,+codes=$(CURDIR)/dv/tests/cases/codes))

# Hard sectors at 18 dB with a global limit of 3, where the model gives two sectors three global
# iterations and the pool runs dry
COVER_SEED_GLOBAL := 5300
$(eval $(call model_top,rt_global_limit,18,6,$(COVER_SEED_GLOBAL),0x5300,4,3))

# The read stream held off for ten and a half sector times, so that three sync marks find every slot
# held and the third force-end finds both recovery slots taken
COVER_HELD_WORDS := 52394
$(BUILD)/rt_held_full/expect.txt: $(MTOP_TOOLS) dv/mk/rt_cover.mk
	@mkdir -p $(BUILD)/rt_held_full
	$(PYTHON) dv/gen/rt_eq_fit.py --snr 22 --out $(BUILD)/rt_held_full/eq.txt
	$(PYTHON) dv/gen/rt_run.py --bin $(MTOP_BIN) --sectors 12 --snr 22 --seed $(MTOP_SEED_HELD) --tag 0x1200 \
	  --out $(BUILD)/rt_held_full/run > $(BUILD)/rt_held_full/run.log
	$(PYTHON) dv/gen/rt_rows.py --set 0 $(MTOP_ZONE) --eq $(BUILD)/rt_held_full/eq.txt --iter-limit 4 \
	  --global-limit 2 --out $(BUILD)/rt_held_full/rows.txt
	$(MTOP_BIN)/read_chain --code dv/tests/cases/codes code_23x152 --rows $(BUILD)/rt_held_full/rows.txt \
	  --samples $(BUILD)/rt_held_full/run.samples --gates $(BUILD)/rt_held_full/run.gates --backend 8 2 2 \
	  --reset-lead $(MTOP_RUN_LEAD) --ready 3 0 $(COVER_HELD_WORDS) > $@.tmp
	@mv $@.tmp $@
	@tail -n 3 $@
$(eval $(call toptest,rt_held_full,sr,+root=$(CURDIR) +python=$(PYTHON) +snr=22 \
	+outdir=$(abspath $(BUILD)/rt_held_full) +eq=$(abspath $(BUILD)/rt_held_full/eq.txt) \
	+model=$(abspath $(BUILD)/rt_held_full) +held=$(COVER_HELD_WORDS) +run_lead=$(MTOP_RUN_LEAD)))
build-rt_held_full: $(BUILD)/rt_held_full/expect.txt
