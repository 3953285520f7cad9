# Decoding engine: global iterations and dispatches from samples against the model's engine vectors and encoder

UNIT_LINT += mk_engine_pass:rtl/engine/mk_engine.f
UNIT_LINT += mk_engine_update:rtl/engine/mk_engine.f

ENGINE_CODES := $(CURDIR)/dv/tests/cases/codes
ENGINE_DPI_SRC := $(CURDIR)/dv/tb/engine/mk_engine_dpi.c \
	$(addprefix $(CURDIR)/dv/model/src/,ldpc_code.c ldpc_encode.c chan_rng.c)
ENGINE_VECTORS := $(BUILD)/engine_vectors/engine.vec
ENGINE_VFLAGS := -CFLAGS -I$(CURDIR)/dv/model/include -LDFLAGS -lm $(ENGINE_DPI_SRC)

# The model's engine vectors, then every encoder case on both target codes
$(eval $(call vtest,engine_global,mk_engine_gi_tb,dv/tb/engine/mk_engine_gi_tb.f,$(ENGINE_VFLAGS),+vectors=$(abspath $(ENGINE_VECTORS)) +code=$(ENGINE_CODES)/code_23x152_dec.hex +code2=$(ENGINE_CODES)/code_17x152_dec.hex))

build-engine_global: $(ENGINE_VECTORS)

# The same cases with two readers, each carrying the sector's samples
$(eval $(call vtest,engine_global_tdmr,mk_engine_gi_tb,dv/tb/engine/mk_engine_gi_tb.f,$(ENGINE_VFLAGS) -GREADERS=2,+vectors=$(abspath $(ENGINE_VECTORS)) +code=$(ENGINE_CODES)/code_23x152_dec.hex +code2=$(ENGINE_CODES)/code_17x152_dec.hex))

build-engine_global_tdmr: $(ENGINE_VECTORS)
