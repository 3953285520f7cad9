# One-cycle read gates at the top

# Re-decode of the starved sector with a one-cycle gate at 1.02 before its result
RT_SNR_rec_gate_short := $(REC_SNR)
$(eval $(call rec_test,rec_gate_short))

TDMR_SNR_rt_tdmr_rec_gate_short := $(TDMR_REC_SNR)
TDMR_CHANNEL_rt_tdmr_rec_gate_short := $(TDMR_BACK_CHANNEL)
$(eval $(call toptest,rt_tdmr_rec_gate_short,tdmr,+root=$(CURDIR) +python=$(PYTHON) +snr=$(TDMR_REC_SNR) \
	+outdir=$(abspath $(BUILD)/rt_tdmr_rec_gate_short) \
	+eq=$(abspath $(BUILD)/rt_tdmr_rec_gate_short/tdmr_eq.txt) \
	+tdmr_channel=$(TDMR_BACK_CHANNEL) +rec_gains=$(TDMR_REC_GAINS) +rec_seed=$(TDMR_REC_SEED) \
	+model_bin=$(abspath $(BUILD))/model/bin))
build-rt_tdmr_rec_gate_short: $(BUILD)/rt_tdmr_rec_gate_short/tdmr_eq.txt $(BUILD)/model/bin/read_chain

# Equalizer adaptation on a set at 2.4 around a one-cycle gate, with a full gate as the control
$(eval $(call rt_test,rt_adapt_gate_short))
$(eval $(call tdmr_test,rt_tdmr_adapt_gate_short))
