# Detector adaptation: keep, restore, freeze, disable and write-back with the line detector's
# decisions, and convergence to a least-squares fit in its own target
UNIT_LINT += mk_det_adapt:rtl/det/mk_det_adapt.f

$(eval $(call vtest,det_adapt,mk_det_adapt_tb,dv/tb/det/mk_det_adapt_tb.f,$(DET_VFLAGS),+case=.))
$(eval $(call vtest,det_adapt_fit,mk_det_adapt_tb,dv/tb/det/mk_det_adapt_tb.f,$(DET_VFLAGS),+case=. +only_fit))

# Predictor jitter at the programmed step exceeds the fit tolerance (see README known issues)
KNOWN_FAIL += det_adapt_fit

.PHONY: det-adapt-case det-adapt-fit-case
build-det_adapt: det-adapt-case
build-det_adapt_fit: det-adapt-fit-case

det-adapt-case:
	@mkdir -p $(BUILD)/det_adapt
	$(PYTHON) dv/gen/det_adapt_case.py --out $(BUILD)/det_adapt

det-adapt-fit-case:
	@mkdir -p $(BUILD)/det_adapt_fit
	$(PYTHON) dv/gen/det_adapt_case.py --out $(BUILD)/det_adapt_fit
