# Preamble estimator against the Cramer-Rao bound of the preamble tone, figures only, outside CI

ITR_BOUND_GATES ?= 64

.PHONY: itr-est-bound
itr-est-bound: $(BUILD)/model/bin/itr_est_bound
	@mkdir -p $(BUILD)/itr_bound
	$(BUILD)/model/bin/itr_est_bound --gates $(ITR_BOUND_GATES) | tee $(BUILD)/itr_bound/itr_est_bound.log
