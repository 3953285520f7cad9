# Soft detector: lint, model comparison, ideal-channel test and schedule proof

DET_F := rtl/det/mk_det.f
DET_TB_F := dv/tb/det/mk_det_tb.f
DET_VECTORS := $(BUILD)/det_model/vectors

# The C++ compile of the detector dominates the test time, so build it without optimization
DET_VFLAGS := -CFLAGS -O0

UNIT_LINT += mk_det:$(DET_F)

# Compare every output LLR with the model's vectors
$(eval $(call vtest,det_model,mk_det_tb,$(DET_TB_F),$(DET_VFLAGS),+vectors=vectors))

# Check bit decisions on noiseless sectors, gaps and erasures
$(eval $(call vtest,det_ideal,mk_det_tb,$(DET_TB_F),$(DET_VFLAGS),+mode=ideal))

.PHONY: det-vectors
build-det_model: det-vectors

# Write the model vectors next to the simulator
det-vectors: $(BUILD)/model/bin/det_vectors
	@rm -rf $(DET_VECTORS) && mkdir -p $(DET_VECTORS)
	$(BUILD)/model/bin/det_vectors $(DET_VECTORS)

# Store schedule: one reader per store and cycle, no read on the word being written
FORMAL += dv/formal/det_sched.sby
