# Read front end: chain tests of the equalizer, framing and conditioning against the model

FRONT_VECTORS := $(BUILD)/model/bin/front_vectors
FRONT_CODES := dv/tests/cases/codes

# Equalizer into framing: beats, energy reports, codeword beats and events
$(eval $(call vtest,front_chain,mk_front_chain_tb,dv/tb/front/mk_front_chain_tb.f,,+vectors=.))

# The same chain with two readers, as in the TDMR build
$(eval $(call vtest,front_chain_tdmr,mk_front_chain_tb,dv/tb/front/mk_front_chain_tb.f,-GREADERS=2,+vectors=.))

# Conditioning alone over twelve gates with different row-1 fields
$(eval $(call vtest,front_cond,mk_front_cond_tb,dv/tb/front/mk_front_cond_tb.f,,+vectors=.))

# Write each test's vectors next to its simulator
.PHONY: front-chain-vectors front-chain-tdmr-vectors front-cond-vectors
build-front_chain: front-chain-vectors
build-front_chain_tdmr: front-chain-tdmr-vectors
build-front_cond: front-cond-vectors

front-chain-vectors: $(FRONT_VECTORS)
	@mkdir -p $(BUILD)/front_chain
	$(FRONT_VECTORS) chain $(BUILD)/front_chain $(FRONT_CODES)

front-chain-tdmr-vectors: $(FRONT_VECTORS)
	@mkdir -p $(BUILD)/front_chain_tdmr
	$(FRONT_VECTORS) chain $(BUILD)/front_chain_tdmr $(FRONT_CODES) 2

front-cond-vectors: $(FRONT_VECTORS)
	@mkdir -p $(BUILD)/front_cond
	$(FRONT_VECTORS) cond $(BUILD)/front_cond

# Conditioning with both erasure detectors on, flags compared with the model
$(eval $(call vtest,front_cond_erase,mk_front_cond_tb,dv/tb/front/mk_front_cond_tb.f,,+vectors=. +erase_model))

.PHONY: front-cond-erase-vectors
build-front_cond_erase: front-cond-erase-vectors

front-cond-erase-vectors: $(FRONT_VECTORS)
	@mkdir -p $(BUILD)/front_cond_erase
	$(FRONT_VECTORS) cond_erase $(BUILD)/front_cond_erase
