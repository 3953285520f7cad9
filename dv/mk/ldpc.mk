# LDPC decoder: lint, model-vector tests and the hazard proof

UNIT_LINT += mk_ldpc:rtl/ldpc/mk_ldpc.f
UNIT_LINT += mk_engine:rtl/engine/mk_engine.f
FORMAL += dv/formal/ldpc_hazard.sby
# The bounded stop-rule proof needs about 20 minutes of one core, so it runs under make
# formal-long, outside CI
FORMAL_LONG += dv/formal/ldpc_stop.sby
FORMAL += dv/formal/ldpc_hazard_cover.sby

LDPC_VECTORS := $(BUILD)/model/bin/ldpc_vectors
LDPC_CODES := dv/tests/cases/codes

# Vector seeds
LDPC_SEED_CODE23 := 2301
LDPC_SEED_CODE17 := 1701
LDPC_SEED_REVERSED := 2399
LDPC_SEED_SMALL := 1601
LDPC_SEED_SMALL_CODE := 1602

# Both target codes in their loaded order, then the 23 x 152 code with every
# layer reversed so that bypass and stalls occur, a reset in mid-decode, and
# after every decode a resume and a decode of a noisy codeword
$(eval $(call vtest,ldpc_codes,mk_ldpc_tb,dv/tb/ldpc/mk_ldpc_tb.f,,+vectors=code23.vec +vectors2=code17.vec +vectors3=reversed.vec +reset_case=3 +reset_cycle=777 +resume_test=1 +replay_test=1 +stuck_test=1))

$(BUILD)/ldpc_codes/code23.vec: $(LDPC_VECTORS) $(LDPC_CODES)/code_23x152_dec.hex
	@mkdir -p $(dir $@)
	$(LDPC_VECTORS) --code $(LDPC_CODES)/code_23x152_dec.hex --out $@ --cases 18 --seed $(LDPC_SEED_CODE23) > $@.log

$(BUILD)/ldpc_codes/code17.vec: $(LDPC_VECTORS) $(LDPC_CODES)/code_17x152_dec.hex
	@mkdir -p $(dir $@)
	$(LDPC_VECTORS) --code $(LDPC_CODES)/code_17x152_dec.hex --out $@ --cases 18 --seed $(LDPC_SEED_CODE17) > $@.log

$(BUILD)/ldpc_codes/reversed.vec: $(LDPC_VECTORS) $(LDPC_CODES)/code_23x152_dec.hex
	@mkdir -p $(dir $@)
	$(LDPC_VECTORS) --code $(LDPC_CODES)/code_23x152_dec.hex --reverse --out $@ --cases 9 --seed $(LDPC_SEED_REVERSED) > $@.log

build-ldpc_codes: $(BUILD)/ldpc_codes/code23.vec $(BUILD)/ldpc_codes/code17.vec $(BUILD)/ldpc_codes/reversed.vec

# A random code at Z = 16, reversed and in its own order
LDPC_SMALL_FLAGS := -GZ=16 -GNB_MAX=32 -GMB_MAX=8 -GNNZ_MAX=128 -GDEG_MAX=16

$(eval $(call vtest,ldpc_small,mk_ldpc_tb,dv/tb/ldpc/mk_ldpc_tb.f,$(LDPC_SMALL_FLAGS),+vectors=reversed.vec +vectors2=ordered.vec +reset_case=20 +reset_cycle=95))

$(BUILD)/ldpc_small/reversed.vec: $(LDPC_VECTORS)
	@mkdir -p $(dir $@)
	$(LDPC_VECTORS) --random 6 24 --z 16 --reverse --out $@ --cases 18 --seed $(LDPC_SEED_SMALL) > $@.log

$(BUILD)/ldpc_small/ordered.vec: $(LDPC_VECTORS)
	@mkdir -p $(dir $@)
	$(LDPC_VECTORS) --random 8 32 --z 16 --out $@ --cases 18 --seed $(LDPC_SEED_SMALL_CODE) > $@.log

build-ldpc_small: $(BUILD)/ldpc_small/reversed.vec $(BUILD)/ldpc_small/ordered.vec

# The engine on both target codes, with a slot buffer model
LDPC_SEED_ENGINE := 4101

$(eval $(call vtest,ldpc_engine,mk_engine_tb,dv/tb/ldpc/mk_engine_tb.f,,+vectors=code23.vec +vectors2=code17.vec))

$(BUILD)/ldpc_engine/code23.vec: $(LDPC_VECTORS) $(LDPC_CODES)/code_23x152_dec.hex
	@mkdir -p $(dir $@)
	$(LDPC_VECTORS) --code $(LDPC_CODES)/code_23x152_dec.hex --out $@ --cases 12 --seed $(LDPC_SEED_ENGINE) > $@.log

$(BUILD)/ldpc_engine/code17.vec: $(LDPC_VECTORS) $(LDPC_CODES)/code_17x152_dec.hex
	@mkdir -p $(dir $@)
	$(LDPC_VECTORS) --code $(LDPC_CODES)/code_17x152_dec.hex --out $@ --cases 12 --seed $(LDPC_SEED_ENGINE) > $@.log

build-ldpc_engine: $(BUILD)/ldpc_engine/code23.vec $(BUILD)/ldpc_engine/code17.vec

# The small codes again, each decode followed by a resume after a channel
# change and by a decode of a noisy copy of a checked codeword
$(eval $(call vtest,ldpc_resume,mk_ldpc_tb,dv/tb/ldpc/mk_ldpc_tb.f,$(LDPC_SMALL_FLAGS),+vectors=reversed.vec +vectors2=ordered.vec +resume_test=1 +replay_test=1 +stuck_test=1))

$(BUILD)/ldpc_resume/%.vec: $(BUILD)/ldpc_small/%.vec
	@mkdir -p $(dir $@)
	cp $< $@

build-ldpc_resume: $(BUILD)/ldpc_resume/reversed.vec $(BUILD)/ldpc_resume/ordered.vec

# The layout size of the decoder (Z = 8), on a random code reversed and one in its own order,
# with a reset in mid-decode, and after every decode a resume and a decode of a noisy codeword
LDPC_Z8_FLAGS := -GZ=8 -GNB_MAX=16 -GMB_MAX=4 -GNNZ_MAX=64 -GDEG_MAX=16
LDPC_SEED_Z8 := 801
LDPC_SEED_Z8_CODE := 802

$(eval $(call vtest,ldpc_z8,mk_ldpc_tb,dv/tb/ldpc/mk_ldpc_tb.f,$(LDPC_Z8_FLAGS),+vectors=reversed.vec +vectors2=ordered.vec +reset_case=20 +reset_cycle=95 +resume_test=1 +replay_test=1 +stuck_test=1))

$(BUILD)/ldpc_z8/reversed.vec: $(LDPC_VECTORS)
	@mkdir -p $(dir $@)
	$(LDPC_VECTORS) --random 4 16 --z 8 --reverse --out $@ --cases 18 --seed $(LDPC_SEED_Z8) > $@.log

$(BUILD)/ldpc_z8/ordered.vec: $(LDPC_VECTORS)
	@mkdir -p $(dir $@)
	$(LDPC_VECTORS) --random 4 12 --z 8 --out $@ --cases 18 --seed $(LDPC_SEED_Z8_CODE) > $@.log

build-ldpc_z8: $(BUILD)/ldpc_z8/reversed.vec $(BUILD)/ldpc_z8/ordered.vec
