# Top-level write-read round trips through the channel generator

RT_SNR ?= 30
RT_SNR_rt_noisy ?= 23
RT_TESTS := rt_write_read rt_nosync rt_trunc rt_backpressure rt_b2b rt_reset rt_noisy rt_offset rt_false_sync

rt_snr = $(or $(RT_SNR_$(1)),$(RT_SNR))

# Equalizer and detector rows fitted to the generator's channel at the test's SNR
$(BUILD)/%/rt_eq.txt: dv/gen/rt_eq_fit.py
	@mkdir -p $(dir $@)
	$(PYTHON) dv/gen/rt_eq_fit.py --snr $(call rt_snr,$*) --out $@

define rt_test
$(eval $(call toptest,$(1),sr,\
	+root=$(CURDIR) +python=$(PYTHON) +snr=$(call rt_snr,$(1)) +outdir=$(abspath $(BUILD)/$(1)) \
	+eq=$(abspath $(BUILD)/$(1)/rt_eq.txt)))
build-$(1): $(BUILD)/$(1)/rt_eq.txt
endef

$(foreach t,$(RT_TESTS),$(eval $(call rt_test,$(t))))
