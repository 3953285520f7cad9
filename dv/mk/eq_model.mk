# Equalizer adaptation against the reference model, every beat, capture and write-back row

EQ_MODEL_TB_F := dv/tb/eq/mk_eq_model_tb.f
EQ_ADAPT_TOOL := $(BUILD)/model/bin/eq_adapt_vectors

define eq_model_case
$(BUILD)/$(1)/eq_adapt_expect.txt: $(EQ_ADAPT_TOOL)
	@mkdir -p $$(dir $$@)
	$(EQ_ADAPT_TOOL) $(BUILD)/$(1) $(2) $(3) $(4)
$$(eval $$(call vtest,$(1),mk_eq_model_tb,$(EQ_MODEL_TB_F),-GREADERS=$(2),+case=.))
build-$(1): $(BUILD)/$(1)/eq_adapt_expect.txt
endef

$(eval $(call eq_model_case,eq_model,1,1,4))
$(eval $(call eq_model_case,eq_model_tdmr,2,2,4))
$(eval $(call eq_model_case,eq_model_seed7,1,7,9))

# The first gate's start marker on the first beat after reset
$(eval $(call eq_model_case,eq_model_first_beat,1,3,0))

