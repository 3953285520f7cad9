# LDPC and detector model: self-test, theory checks and fixed-point gap

MODELD_DIR := $(BUILD)/modeld
MODELD_CODES := dv/tests/cases/codes
MODELD_BIN := $(BUILD)/model/bin

# Named seeds
MODELD_SEED_SELFTEST := 7
MODELD_SEED_THEORY := 17152
MODELD_SEED_DETECTOR := 1
MODELD_SEED_DECODER_GAP := 2
MODELD_SEED_CHAIN_GAP := 3

# Sweep sizes and grids
MODELD_FRAMES ?= 200
MODELD_GAP_FRAMES ?= 2000
MODELD_CHAIN_SECTORS ?= 300
MODELD_CHAIN_FAILURE ?= 0.1
MODELD_ITERATIONS ?= 20
MODELD_GAP_17 := 3.40,3.45,3.50,3.55,3.60,3.65,3.70,3.75
MODELD_GAP_23 := 3.00,3.05,3.10,3.15,3.20,3.25,3.30,3.35
MODELD_CHAIN_17 := 6.80,6.85,6.90,6.95,7.00
MODELD_CHAIN_23 := 6.30,6.35,6.40,6.45,6.50

.PHONY: model-ldpc-sanity model-det-sanity model-ldpc-gap model-chain-gap

# Model self-test: short theory checks of both paths
TESTS += model_d
.PHONY: build-model_d run-model_d test-model_d
build-model_d: $(MODELD_BIN)/det_sweep $(MODELD_BIN)/ldpc_sweep
run-model_d:
	@mkdir -p $(BUILD)/model_d
	$(MODELD_BIN)/det_sweep --count 20000 --seed $(MODELD_SEED_DETECTOR) | tee $(BUILD)/model_d/det.log
	@grep -q "^PASS: 0" $(BUILD)/model_d/det.log
	$(MODELD_BIN)/ldpc_sweep --code $(MODELD_CODES)/code_17x152_dec.hex --ebn0 2.8,4.0 --frames 10 \
	  --decoders minsum,sumproduct,fixed --seed $(MODELD_SEED_SELFTEST) --check | tee $(BUILD)/model_d/ldpc.log
	@grep -q "^PASS: 0" $(BUILD)/model_d/ldpc.log
	@echo "model_d: PASS"
test-model_d: build-model_d
	@$(MAKE) --no-print-directory run-model_d

# Hold the double-precision decoders to theory on the 17 x 152 code
model-ldpc-sanity: $(MODELD_BIN)/ldpc_sweep
	@mkdir -p $(MODELD_DIR)
	$(MODELD_BIN)/ldpc_sweep --code $(MODELD_CODES)/code_17x152_dec.hex --ebn0 2.8,3.4,3.6,3.8,4.0 \
	  --frames $(MODELD_FRAMES) --iterations $(MODELD_ITERATIONS) --seed $(MODELD_SEED_THEORY) --check \
	  | tee $(MODELD_DIR)/ldpc_sanity.log
	@grep -q "^PASS: 0" $(MODELD_DIR)/ldpc_sanity.log

# Hold the double-precision detector to theory
model-det-sanity: $(MODELD_BIN)/det_sweep
	@mkdir -p $(MODELD_DIR)
	$(MODELD_BIN)/det_sweep --count 200000 --seed $(MODELD_SEED_DETECTOR) | tee $(MODELD_DIR)/det_sanity.log
	@grep -q "^PASS: 0" $(MODELD_DIR)/det_sanity.log

# Measure the fixed-point decoder against double-precision min-sum at a FER of 1e-2
define modeld_gap
.PHONY: model-ldpc-gap-$(1)
model-ldpc-gap: model-ldpc-gap-$(1)
model-ldpc-gap-$(1): $(MODELD_BIN)/ldpc_sweep
	@mkdir -p $(MODELD_DIR)
	$(MODELD_BIN)/ldpc_sweep --code $(MODELD_CODES)/code_$(1)x152_dec.hex --ebn0 $(MODELD_GAP_$(1)) \
	  --frames $(MODELD_GAP_FRAMES) --iterations $(MODELD_ITERATIONS) --decoders minsum,fixed \
	  --gap 0.01 0.25 --seed $(MODELD_SEED_DECODER_GAP)$(1)152 | tee $(MODELD_DIR)/ldpc_gap_$(1).log
	@grep -q "^PASS: 0" $(MODELD_DIR)/ldpc_gap_$(1).log
endef

# Measure the gap through the detector and the decoder, first pass only, at a smaller size
define modeld_chain
.PHONY: model-chain-gap-$(1)
model-chain-gap: model-chain-gap-$(1)
model-chain-gap-$(1): $(MODELD_BIN)/chain_sweep
	@mkdir -p $(MODELD_DIR)
	$(MODELD_BIN)/chain_sweep --code $(MODELD_CODES)/code_$(1)x152_dec.hex --snr $(MODELD_CHAIN_$(1)) \
	  --sectors $(MODELD_CHAIN_SECTORS) --iterations $(MODELD_ITERATIONS) --gap $(MODELD_CHAIN_FAILURE) 0.25 \
	  --seed $(MODELD_SEED_CHAIN_GAP)$(1)152 | tee $(MODELD_DIR)/chain_gap_$(1).log
	@grep -q "^PASS: 0" $(MODELD_DIR)/chain_gap_$(1).log
endef

$(foreach code,17 23,$(eval $(call modeld_gap,$(code))))
$(foreach code,17 23,$(eval $(call modeld_chain,$(code))))
