# Engine vectors from the read chain model: written sectors, the channel generator, the model chain

ENGVEC_DIR := $(BUILD)/engine_vectors
ENGVEC_BIN := $(BUILD)/model/bin
ENGVEC_SNR ?= 19
ENGVEC_SECTORS ?= 16
ENGVEC_CASES ?= 16

# Named seeds
ENGVEC_SEED_CHANNEL := 1900

.PHONY: engine-vectors
engine-vectors: $(ENGVEC_DIR)/engine.vec

$(ENGVEC_DIR)/engine.vec: $(ENGVEC_BIN)/read_chain $(ENGVEC_BIN)/wpath_vectors dv/gen/rt_run.py dv/gen/rt_rows.py \
  dv/gen/rt_eq_fit.py dv/gen/channel.py
	@mkdir -p $(ENGVEC_DIR)
	$(PYTHON) dv/gen/rt_eq_fit.py --snr $(ENGVEC_SNR) --out $(ENGVEC_DIR)/eq.txt
	$(PYTHON) dv/gen/rt_run.py --bin $(ENGVEC_BIN) --sectors $(ENGVEC_SECTORS) --snr $(ENGVEC_SNR) \
	  --seed $(ENGVEC_SEED_CHANNEL) --out $(ENGVEC_DIR)/run
	$(PYTHON) dv/gen/rt_rows.py --set 0 --ratio 1.02 --seed 0x1D2C --eq $(ENGVEC_DIR)/eq.txt --iter-limit 4 \
	  --budget 9902 --sector-time 4951 --commit-time 600 --global-cost 7300 --global-limit 2 --out $(ENGVEC_DIR)/rows.txt
	$(ENGVEC_BIN)/read_chain --code dv/tests/cases/codes code_23x152 --rows $(ENGVEC_DIR)/rows.txt \
	  --samples $(ENGVEC_DIR)/run.samples --gates $(ENGVEC_DIR)/run.gates --engine-vectors $@ $(ENGVEC_CASES) \
	  | tee $(ENGVEC_DIR)/chain.log
