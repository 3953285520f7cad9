# Equalizer LMS: convergence to a least-squares fit, keep, restore, limits, freeze and write-back
$(eval $(call vtest,eq_lms,mk_eq_lms_tb,dv/tb/eq/mk_eq_lms_tb.f,,+case=.))
$(eval $(call vtest,eq_lms_tdmr,mk_eq_lms_tb,dv/tb/eq/mk_eq_lms_tb.f,-GREADERS=2,+case=.))

# Joint adaptation of taps and target against the joint least-squares fit, on the same samples
$(eval $(call vtest,eq_lms_joint,mk_eq_lms_tb,dv/tb/eq/mk_eq_lms_tb.f,,+case=. +only=joint))
build-eq_lms_joint: eq-lms-joint-case

# The joint fit is not reached within the 8,000-beat gate (see README known issues)
KNOWN_FAIL += eq_lms_joint

# The per-reader split of the TDMR fit is set only by the readers' own noise and is reached
# far more slowly than the gate lasts (see README known issues)
KNOWN_FAIL += eq_lms_tdmr

.PHONY: eq-lms-case eq-lms-tdmr-case eq-lms-joint-case
build-eq_lms: eq-lms-case
build-eq_lms_tdmr: eq-lms-tdmr-case

eq-lms-case:
	@mkdir -p $(BUILD)/eq_lms
	$(PYTHON) dv/gen/eq_lms_case.py --readers 1 --out $(BUILD)/eq_lms

eq-lms-tdmr-case:
	@mkdir -p $(BUILD)/eq_lms_tdmr
	$(PYTHON) dv/gen/eq_lms_case.py --readers 2 --out $(BUILD)/eq_lms_tdmr

eq-lms-joint-case:
	@mkdir -p $(BUILD)/eq_lms_joint
	$(PYTHON) dv/gen/eq_lms_case.py --readers 1 --out $(BUILD)/eq_lms_joint
