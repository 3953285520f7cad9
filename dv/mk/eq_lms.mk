# Equalizer LMS: convergence to a least-squares fit, keep, restore, limits, freeze and write-back
$(eval $(call vtest,eq_lms,mk_eq_lms_tb,dv/tb/eq/mk_eq_lms_tb.f,,+case=.))
$(eval $(call vtest,eq_lms_tdmr,mk_eq_lms_tb,dv/tb/eq/mk_eq_lms_tb.f,-GREADERS=2,+case=.))

.PHONY: eq-lms-case eq-lms-tdmr-case
build-eq_lms: eq-lms-case
build-eq_lms_tdmr: eq-lms-tdmr-case

eq-lms-case:
	@mkdir -p $(BUILD)/eq_lms
	$(PYTHON) dv/gen/eq_lms_case.py --readers 1 --out $(BUILD)/eq_lms

eq-lms-tdmr-case:
	@mkdir -p $(BUILD)/eq_lms_tdmr
	$(PYTHON) dv/gen/eq_lms_case.py --readers 2 --out $(BUILD)/eq_lms_tdmr
