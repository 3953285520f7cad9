# Recovery unit: lint and testbench

RECOVERY_F := rtl/recovery/mk_recovery.f
RECOVERY_TB_F := dv/tb/recovery/mk_recovery_tb.f

UNIT_LINT += mk_recovery:$(RECOVERY_F)

$(eval $(call vtest,recovery,mk_recovery_tb,$(RECOVERY_TB_F),,+seed=3 +cycles=200000))

# Recovery at the top: re-decodes, jobs under back-to-back reads, reset in mid-job, credit registers
REC_TESTS := rec_redecode rec_reset rec_b2b top_credit

# A noisy channel, so that one LDPC iteration at the line leaves errors that a re-decode corrects
REC_SNR := 23
$(foreach t,$(REC_TESTS),$(eval RT_SNR_$(t) ?= $(REC_SNR)))

define rec_test
$(eval $(call toptest,$(1),sr,\
	+root=$(CURDIR) +python=$(PYTHON) +snr=$(REC_SNR) +outdir=$(abspath $(BUILD)/$(1)) \
	+eq=$(abspath $(BUILD)/$(1)/rt_eq.txt)))
build-$(1): $(BUILD)/$(1)/rt_eq.txt
endef

$(foreach t,$(REC_TESTS),$(eval $(call rec_test,$(t))))
