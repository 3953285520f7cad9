# Top-level write-read round trips through the channel generator

RT_SNR ?= 30
RT_SNR_rt_noisy ?= 23
RT_TESTS := rt_write_read rt_nosync rt_trunc rt_backpressure rt_b2b rt_reset rt_noisy rt_offset rt_false_sync \
	rt_gate_short_pair rt_gate_short_sector rt_gate_short_gap

rt_snr = $(or $(RT_SNR_$(1)),$(RT_SNR))

# Every status beat of a single-gate round trip is compared with the read chain model; give
# RT_MODEL_STATUS= to leave the comparison out
RT_MODEL_STATUS ?= +model_status

# Equalizer and detector rows fitted to the generator's channel at the test's SNR
$(BUILD)/%/rt_eq.txt: dv/gen/rt_eq_fit.py
	@mkdir -p $(dir $@)
	$(PYTHON) dv/gen/rt_eq_fit.py --snr $(call rt_snr,$*) --out $@

define rt_test
$(eval $(call toptest,$(1),sr,\
	+root=$(CURDIR) +python=$(PYTHON) +snr=$(call rt_snr,$(1)) +outdir=$(abspath $(BUILD)/$(1)) \
	+eq=$(abspath $(BUILD)/$(1)/rt_eq.txt) $(RT_MODEL_STATUS) +model_bin=$(abspath $(BUILD))/model/bin))
build-$(1): $(BUILD)/$(1)/rt_eq.txt $(BUILD)/model/bin/read_chain
endef

$(foreach t,$(RT_TESTS),$(eval $(call rt_test,$(t))))

# Round trip through the RTL write path, with the written bits compared with the write path model and
# every status beat with the read chain model whatever RT_MODEL_STATUS says
RT_SNR_rt_write_model ?= 23
$(eval $(call toptest,rt_write_model,sr,\
	+root=$(CURDIR) +python=$(PYTHON) +snr=$(call rt_snr,rt_write_model) +outdir=$(abspath $(BUILD)/rt_write_model) \
	+eq=$(abspath $(BUILD)/rt_write_model/rt_eq.txt) +model_status +model_bin=$(abspath $(BUILD))/model/bin))
build-rt_write_model: $(BUILD)/rt_write_model/rt_eq.txt $(BUILD)/model/bin/read_chain $(BUILD)/model/bin/wpath_vectors
