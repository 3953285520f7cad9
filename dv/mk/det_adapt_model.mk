# Detector adaptation against the reference model, every capture and write-back row

DET_ADAPT_MODEL_TB_F := dv/tb/det/mk_det_adapt_model_tb.f
DET_ADAPT_TOOL := $(BUILD)/model/bin/det_adapt_vectors

$(BUILD)/det_adapt_model/det_adapt_expect.txt: $(DET_ADAPT_TOOL)
	@mkdir -p $(dir $@)
	$(DET_ADAPT_TOOL) $(BUILD)/det_adapt_model 1

$(eval $(call vtest,det_adapt_model,mk_det_adapt_model_tb,$(DET_ADAPT_MODEL_TB_F),,+case=.))
build-det_adapt_model: $(BUILD)/det_adapt_model/det_adapt_expect.txt
