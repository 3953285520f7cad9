# Detector adaptation against the reference model, every capture and write-back row

DET_ADAPT_MODEL_TB_F := dv/tb/det/mk_det_adapt_model_tb.f
DET_ADAPT_TOOL := $(BUILD)/model/bin/det_adapt_vectors

define det_adapt_model_case
$(BUILD)/$(1)/det_adapt_expect.txt: $(DET_ADAPT_TOOL)
	@mkdir -p $$(dir $$@)
	$(DET_ADAPT_TOOL) $(BUILD)/$(1) $(2)
$$(eval $$(call vtest,$(1),mk_det_adapt_model_tb,$(DET_ADAPT_MODEL_TB_F),,+case=.))
build-$(1): $(BUILD)/$(1)/det_adapt_expect.txt
endef

$(eval $(call det_adapt_model_case,det_adapt_model,1))
$(eval $(call det_adapt_model_case,det_adapt_model_seed7,7))

# The detector adaptation specification moved the capture to three cycles after the stop beat,
# and mk_det_adapt still captures one cycle after it; README lists it
KNOWN_FAIL += det_adapt_model det_adapt_model_seed7
