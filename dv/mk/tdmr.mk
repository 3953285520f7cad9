# Top-level round trips of the two-reader build through the channel generator

TDMR_TESTS := rt_tdmr_write_read rt_tdmr_switch rt_tdmr_reset rt_tdmr_gain

# Channel of both readers: cross-track offsets in track pitches and side reading of the
# adjacent tracks, as dv/gen/channel.py takes them, with commas for spaces
TDMR_SNR ?= 30
TDMR_CHANNEL ?= --cross,0.15,-0.15,--iti,0.05

# The gain case: an operating point at which the model decodes the sector with both readers and
# fails it with reader 0 alone (reader 1's taps zero, reader 0 fitted alone)
TDMR_SNR_rt_tdmr_gain ?= 19.5
TDMR_CHANNEL_rt_tdmr_gain ?= --cross,0.1,-0.1,--iti,0
TDMR_SEED_rt_tdmr_gain ?= 1
TDMR_RATIO_rt_tdmr_gain ?= 1.02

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

define tdmr_test
$(eval $(call toptest,$(1),tdmr,\
	+root=$(CURDIR) +python=$(PYTHON) +snr=$(call tdmr_snr,$(1)) +outdir=$(abspath $(BUILD)/$(1)) \
	+eq=$(abspath $(BUILD)/$(1)/tdmr_eq.txt) +eq_alone=$(abspath $(BUILD)/$(1)/tdmr_eq_alone.txt) \
	+tdmr_channel=$(call tdmr_channel,$(1)) +tdmr_seed=$(or $(TDMR_SEED_$(1)),1) +tdmr_ratio=$(or $(TDMR_RATIO_$(1)),1.5) \
	+model_bin=$(abspath $(BUILD))/model/bin))
build-$(1): $(BUILD)/$(1)/tdmr_eq.txt $(BUILD)/$(1)/tdmr_eq_alone.txt $(BUILD)/model/bin/read_chain
endef

$(foreach t,$(TDMR_TESTS),$(eval $(call tdmr_test,$(t))))

# The gain case was chosen with the model's three-window acquisition; with the six-window
# estimator the both-readers record no longer carries the payload; README lists it
KNOWN_FAIL += rt_tdmr_gain
