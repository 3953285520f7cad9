# Equalizer adaptation against the reference model, every beat, capture and write-back row

EQ_MODEL_TB_F := dv/tb/eq/mk_eq_model_tb.f
EQ_ADAPT_TOOL := $(BUILD)/model/bin/eq_adapt_vectors
EQ_REQUEST_TOOL := $(BUILD)/eq_tools/eq_request_plan

define eq_model_case
$(BUILD)/$(1)/eq_adapt_expect.txt: $(EQ_ADAPT_TOOL)
	@mkdir -p $$(dir $$@)
	$(EQ_ADAPT_TOOL) $(BUILD)/$(1) $(2) $(3) $(4)
$$(eval $$(call vtest,$(1),mk_eq_model_tb,$(EQ_MODEL_TB_F),-GREADERS=$(2),+case=. $(5)))
build-$(1): $(BUILD)/$(1)/eq_adapt_expect.txt
endef

$(eval $(call eq_model_case,eq_model,1,1,4))
$(eval $(call eq_model_case,eq_model_tdmr,2,2,4))
$(eval $(call eq_model_case,eq_model_seed7,1,7,9))

# The first gate's start marker on the first beat after reset
$(eval $(call eq_model_case,eq_model_first_beat,1,3,0))

# Capture requests before, at and after each gate's close, the expected captures taken from the
# model's values at the cycle the specification gives
$(EQ_REQUEST_TOOL): dv/tb/eq/eq_request_plan.c $(BUILD)/model/libmk.a
	@mkdir -p $(dir $@)
	$(MODEL_CC) $(MODEL_CFLAGS) $< $(BUILD)/model/libmk.a -lm -o $@

define eq_request_case
$(call eq_model_case,$(1),$(2),$(3),4,+requests)
$(BUILD)/$(1)/eq_request.txt: $(EQ_REQUEST_TOOL) $(BUILD)/$(1)/eq_adapt_expect.txt
	$(EQ_REQUEST_TOOL) $(BUILD)/$(1) $(2) $(3)
build-$(1): $(BUILD)/$(1)/eq_request.txt
endef

$(eval $(call eq_request_case,eq_model_request,1,11))
$(eval $(call eq_request_case,eq_model_request_tdmr,2,12))

# Gates whose start beat carries their own stop, one closing while the rows of the gate that its
# start ends are still queued, one after a closed gate on the same set and one without adaptation
$(BUILD)/eq_model_one_beat/eq_adapt_expect.txt: $(EQ_ADAPT_TOOL)
	@mkdir -p $(dir $@)
	$(EQ_ADAPT_TOOL) $(BUILD)/eq_model_one_beat 1 21 4 one_beat
$(eval $(call vtest,eq_model_one_beat,mk_eq_model_tb,$(EQ_MODEL_TB_F),-GREADERS=1,+case=.))
build-eq_model_one_beat: $(BUILD)/eq_model_one_beat/eq_adapt_expect.txt
