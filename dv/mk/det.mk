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

# Detector on equalized samples: two sectors at the design SNR from the write path model and the
# channel generator, through conditioning, timing recovery, the equalizer and framing of read_chain
DETC_DIR := $(BUILD)/det_chain
DETC_SNR := 19
DETC_SEED := 5150
DETC_TOOLS := $(BUILD)/model/bin/read_chain $(BUILD)/model/bin/wpath_vectors \
	$(BUILD)/model/bin/det_chain_vectors dv/gen/rt_run.py dv/gen/rt_rows.py dv/gen/rt_eq_fit.py \
	dv/gen/channel.py

$(DETC_DIR)/vectors/cases.txt: $(DETC_TOOLS) dv/mk/det.mk
	@rm -rf $(DETC_DIR)/vectors $(DETC_DIR)/line && mkdir -p $(DETC_DIR)/vectors $(DETC_DIR)/line
	$(PYTHON) dv/gen/rt_eq_fit.py --snr $(DETC_SNR) --out $(DETC_DIR)/eq.txt
	$(PYTHON) dv/gen/rt_run.py --bin $(BUILD)/model/bin --sectors 2 --ratio 1.5 --snr $(DETC_SNR) \
	  --seed $(DETC_SEED) --tag 0x5150 --out $(DETC_DIR)/run > $(DETC_DIR)/run.log
	$(PYTHON) dv/gen/rt_rows.py --set 0 --ratio 1.5 --seed 0x1D2C --eq $(DETC_DIR)/eq.txt \
	  --out $(DETC_DIR)/rows.txt
	$(BUILD)/model/bin/read_chain --code dv/tests/cases/codes code_23x152 --rows $(DETC_DIR)/rows.txt \
	  --samples $(DETC_DIR)/run.samples --gates $(DETC_DIR)/run.gates \
	  --det-in $(DETC_DIR)/line/gate > $(DETC_DIR)/line/read_chain.txt
	$(BUILD)/model/bin/det_chain_vectors $(DETC_DIR)/vectors $(DETC_DIR)/line/gate0.det \
	  $(DETC_DIR)/line/gate1.det

$(eval $(call vtest,det_chain,mk_det_tb,$(DET_TB_F),$(DET_VFLAGS),+vectors=vectors))
build-det_chain: $(DETC_DIR)/vectors/cases.txt
