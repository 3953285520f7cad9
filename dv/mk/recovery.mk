# Recovery unit: lint and testbench

RECOVERY_F := rtl/recovery/mk_recovery.f
RECOVERY_TB_F := dv/tb/recovery/mk_recovery_tb.f

UNIT_LINT += mk_recovery:$(RECOVERY_F)

$(eval $(call vtest,recovery,mk_recovery_tb,$(RECOVERY_TB_F),,+seed=3 +cycles=200000))

# A slot's job finishing while the other slot's result is started and not yet taken
$(eval $(call vtest,recovery_offer,mk_recovery_tb,$(RECOVERY_TB_F),,+case=offer))

# Recovery at the top: re-decodes, jobs under back-to-back reads, reset in mid-job, credit registers
REC_TESTS := rec_redecode rec_reset rec_b2b top_credit

# A noisy channel, so that one LDPC iteration at the line leaves errors that a re-decode corrects
REC_SNR := 23
$(foreach t,$(REC_TESTS),$(eval RT_SNR_$(t) ?= $(REC_SNR)))

define rec_test
$(eval $(call toptest,$(1),sr,\
	+root=$(CURDIR) +python=$(PYTHON) +snr=$(REC_SNR) +outdir=$(abspath $(BUILD)/$(1)) \
	+eq=$(abspath $(BUILD)/$(1)/rt_eq.txt) +model_bin=$(abspath $(BUILD))/model/bin))
build-$(1): $(BUILD)/$(1)/rt_eq.txt $(BUILD)/model/bin/read_chain
endef

$(foreach t,$(REC_TESTS),$(eval $(call rec_test,$(t))))

# Two results that meet on the read stream, on one reader and on two, with a clean channel so that
# both re-decodes must return their payloads
REC_ORDER_SNR := 30
REC_ORDER_CHANNEL := --cross,0.15,-0.15,--iti,0.05
RT_SNR_rec_result_order ?= $(REC_ORDER_SNR)
TDMR_SNR_rec_tdmr_result_order ?= $(REC_ORDER_SNR)
TDMR_CHANNEL_rec_tdmr_result_order ?= $(REC_ORDER_CHANNEL)

$(eval $(call toptest,rec_result_order,sr,+root=$(CURDIR) +python=$(PYTHON) +snr=$(REC_ORDER_SNR) \
	+outdir=$(abspath $(BUILD)/rec_result_order) +eq=$(abspath $(BUILD)/rec_result_order/rt_eq.txt)))
build-rec_result_order: $(BUILD)/rec_result_order/rt_eq.txt

$(eval $(call toptest,rec_tdmr_result_order,tdmr,+root=$(CURDIR) +python=$(PYTHON) +snr=$(REC_ORDER_SNR) \
	+outdir=$(abspath $(BUILD)/rec_tdmr_result_order) +eq=$(abspath $(BUILD)/rec_tdmr_result_order/tdmr_eq.txt) \
	+tdmr_channel=$(REC_ORDER_CHANNEL)))
build-rec_tdmr_result_order: $(BUILD)/rec_tdmr_result_order/tdmr_eq.txt

# Recovery jobs in the back-end model: command outcomes, aborts for ready sectors and results
TESTS += model_rec
.PHONY: build-model_rec run-model_rec test-model_rec
build-model_rec: $(BUILD)/model/bin/backend_run
run-model_rec:
	@echo "model_rec: dv/tests/cases/backend/recovery.run"
	@$(BUILD)/model/bin/backend_run dv/tests/cases/backend/recovery.run > $(BUILD)/model_rec.log \
	  || { tail -n 20 $(BUILD)/model_rec.log; echo "model_rec: FAIL"; exit 1; }
	@grep -E "^(cmd|job) " $(BUILD)/model_rec.log
	@tail -n 3 $(BUILD)/model_rec.log
	@grep -Eq "^cmd 0 +300 +1 +1 +8 +1$$" $(BUILD)/model_rec.log \
	  && grep -Eq "^cmd 3 +9002 +0 +1 +8 +2$$" $(BUILD)/model_rec.log \
	  && grep -Eq "^cmd 4 +9003 +1 +0 +8 +2$$" $(BUILD)/model_rec.log \
	  && grep -Eq "^cmd 6 +40001 +0 +1 +8 +1$$" $(BUILD)/model_rec.log \
	  && grep -Eq "^job 0 +0 +0 +0 +9006 +9008 " $(BUILD)/model_rec.log \
	  && grep -Eq "^job 1 +1 +1 +1 +9011 +9013 " $(BUILD)/model_rec.log \
	  && grep -Eq "^job 2 +1 +1 +1 +40004 +40006 " $(BUILD)/model_rec.log \
	  || { echo "model_rec: FAIL a command outcome or request cycle differs from the recovery specification"; exit 1; }
	@echo "model_rec: PASS"
test-model_rec: build-model_rec
	@$(MAKE) --no-print-directory run-model_rec
