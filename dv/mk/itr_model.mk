# Timing recovery against its bit-exact model

ITRM_GEN := dv/gen/channel.py
ITRM_TOOL := $(BUILD)/model/bin/itrx_vectors
ITRM_TB_F := dv/tb/itr_model/mk_itr_model_tb.f
ITRM_TDMR_CASE := dv/tests/cases/channel/r240n_tdmr_seed_kestrel

# Named channel seeds
ITRM_SEED_LOW := 5101
ITRM_SEED_HIGH := 5102
ITRM_SEED_MID := 5103
ITRM_SEED_SWITCH := 5104
ITRM_SEED_SECTOR := 5105
ITRM_SEED_TIGHT := 5106
ITRM_SEED_TWO_READERS := 5107
ITRM_SEED_SHORT := 5108
ITRM_SEED_SHORTER := 5109
ITRM_SEED_LATE := 5110
ITRM_SEED_LOW_GAINS := 6130
ITRM_SEED_FIRST := 5111
ITRM_SEED_BOTH := 5112
ITRM_SEED_PAIR_SWITCH := 5113
ITRM_SEED_NOISE := 6101
ITRM_SEED_NOISE_PAIR := 6102
ITRM_SEED_NOISE_CLAMP := 6129
ITRM_SEED_WIDE := 6109

# Channel cases: name, generator arguments
ITRM_CASES := \
  low:--ratio=1.02:--offset=0.003:--phase=0.45:--pattern=3:--seed=$(ITRM_SEED_LOW):--bits=1200 \
  high:--ratio=2.4:--offset=-0.003:--phase=0.2:--pattern=0:--seed=$(ITRM_SEED_HIGH):--bits=1200:--acq-gains:11:2:19:1:24 \
  mid:--ratio=1.7:--offset=0.003:--phase=0.6:--pattern=1:--seed=$(ITRM_SEED_MID):--bits=1200 \
  switch:--ratio=2.4:--offset=-0.003:--phase=0.3:--pattern=2:--seed=$(ITRM_SEED_SWITCH):--bits=1200:--next-ratio=1.02:--next-offset=0.003:--next-phase=0.7:--next-pattern=1:--gap=12:--acq-gains:11:1:18:3:20 \
  first:--ratio=1.5:--offset=-0.003:--phase=0.35:--pattern=2:--seed=$(ITRM_SEED_FIRST):--bits=1200:--lead=1 \
  late:--ratio=1.2:--offset=-0.003:--phase=0.85:--pattern=2:--seed=$(ITRM_SEED_LATE):--bits=1200:--handover=100:--kp=10:--ki=17:--acq-gains:9:2:16:1:25 \
  sector:--ratio=1.02:--offset=0.003:--phase=0.1:--pattern=0:--seed=$(ITRM_SEED_SECTOR):--bits=39100 \
  tight:--ratio=1.5:--offset=0.003:--phase=0.4:--pattern=0:--seed=$(ITRM_SEED_TIGHT):--bits=1200:--next-ratio=1.02:--next-offset=0.003:--next-phase=0.8:--next-pattern=2:--gap=1:--acq-gains:11:2:19:1:32 \
  pair:--ratio=1.02:--offset=0.003:--phase=0.25:--pattern=1:--seed=$(ITRM_SEED_TWO_READERS):--bits=1200:--readers=2:--reader-delay=-1.25:--acq-gains:12:3:19:3:60 \
  both:--ratio=1.5:--offset=-0.003:--phase=0.7:--pattern=2:--seed=$(ITRM_SEED_BOTH):--bits=1200:--readers=2:--reader-delay=1.5:--both-readers:--kp=12:--kp-frac=0:--ki=20:--ki-frac=1:--acq-gains:12:2:20:1:24 \
  pairswitch:--ratio=1.5:--offset=0.003:--phase=0.4:--pattern=1:--seed=$(ITRM_SEED_PAIR_SWITCH):--bits=600:--readers=2:--reader-delay=1.5:--both-readers:--kp=12:--kp-frac=2:--ki=21:--ki-frac=2:--next-ratio=1.02:--next-offset=-0.003:--next-phase=0.7:--next-pattern=2:--gap=1:--acq-gains:12:2:20:3:32

# Generate every channel case
$(BUILD)/itr_model/cases.done: $(ITRM_GEN) dv/mk/itr_model.mk
	@mkdir -p $(BUILD)/itr_model $(BUILD)/itr_model_tdmr $(BUILD)/itr_model_wide
	@for c in $(ITRM_CASES); do \
	  name=$${c%%:*}; args=$$(echo $${c#*:} | tr ':' ' '); \
	  echo "itr_model: channel case $$name"; \
	  $(PYTHON) $(ITRM_GEN) $$args --out $(BUILD)/itr_model/$$name > /dev/null || exit 1; \
	done
	@touch $@

# Model vectors, one file per test
$(BUILD)/itr_model/vectors.txt: $(BUILD)/itr_model/cases.done $(ITRM_TOOL)
	$(ITRM_TOOL) --readers 1 --out $@ $(BUILD)/itr_model/low@100 $(BUILD)/itr_model/first \
	  $(BUILD)/itr_model/low $(BUILD)/itr_model/high $(BUILD)/itr_model/mid \
	  $(BUILD)/itr_model/switch $(BUILD)/itr_model/late $(BUILD)/itr_model/sector \
	  $(BUILD)/itr_model/tight noise:$(ITRM_SEED_NOISE):12 noise:$(ITRM_SEED_NOISE_CLAMP):12

$(BUILD)/itr_model_tdmr/vectors.txt: $(BUILD)/itr_model/cases.done $(ITRM_TOOL) $(ITRM_TDMR_CASE).samples
	$(ITRM_TOOL) --readers 2 --out $@ $(ITRM_TDMR_CASE) $(BUILD)/itr_model/pair@120 \
	  $(BUILD)/itr_model/pair $(BUILD)/itr_model/both noise:$(ITRM_SEED_NOISE_PAIR):12

$(BUILD)/itr_model_wide/vectors.txt: $(ITRM_TOOL)
	@mkdir -p $(dir $@)
	$(ITRM_TOOL) --readers 1 --out $@ widenoise:$(ITRM_SEED_WIDE):12 lownoise:$(ITRM_SEED_LOW_GAINS):12

$(BUILD)/itr_model_reset/vectors.txt: $(BUILD)/itr_model/cases.done $(ITRM_TOOL) $(ITRM_TDMR_CASE).samples
	@mkdir -p $(dir $@)
	$(ITRM_TOOL) --readers 2 --reset-cycles 1 --out $@ $(ITRM_TDMR_CASE) $(BUILD)/itr_model/pair@120 \
	  $(BUILD)/itr_model/pair

# Single gates at 1.02, 1.2, 1.5, 1.7 and 2.4, a reset inside a gate, a gate in the second
# cycle after reset, zone switches 12 and 1 cycles after a stop, a late handover, a whole sector,
# and random samples under random zone fields, one seed of which reaches the period clamp
$(eval $(call vtest,itr_model,mk_itr_model_tb,$(ITRM_TB_F),,+vectors=vectors.txt))
build-itr_model: $(BUILD)/itr_model/vectors.txt

# Random samples with loop gains far above the recommended ones, whose phase corrections push
# the interpolator base of laid instants past its upper clamp
$(eval $(call vtest,itr_model_wide,mk_itr_model_tb,$(ITRM_TB_F),,+vectors=vectors.txt))
build-itr_model_wide: $(BUILD)/itr_model_wide/vectors.txt

# Two readers, with a reset inside a gate, a gate that uses both readers in the loop, and random
# samples
$(eval $(call vtest,itr_model_tdmr,mk_itr_model_tb,$(ITRM_TB_F),-GREADERS=2,+vectors=vectors.txt))
build-itr_model_tdmr: $(BUILD)/itr_model_tdmr/vectors.txt

# Two readers combined into one weighted stream ahead of the short path: the two-reader gates with
# both weights at 4 and THRESHOLD 36, a switch one cycle after the stop from the weighted stream to
# summed terms and one the other way, then random gates with drawn weights, both readers on three in
# four, and gaps from one cycle, so that rows of both kinds meet in the pipeline
ITRM_SEED_WEIGHTS := 6161
$(BUILD)/itr_model_weights/vectors.txt: $(BUILD)/itr_model/cases.done $(ITRM_TOOL)
	@mkdir -p $(dir $@)
	$(ITRM_TOOL) --readers 2 --field 93:1:1 --field 116:3:4 --field 119:3:4 --field 73:8:36 --out $@ \
	  $(BUILD)/itr_model/pair $(BUILD)/itr_model/both \
	  $(BUILD)/itr_model/pairswitch,1:116:3:0,1:119:3:0,1:73:8:18 \
	  $(BUILD)/itr_model/pairswitch,0:116:3:0,0:119:3:0,0:73:8:18 weightnoise:$(ITRM_SEED_WEIGHTS):16 \
	  > $(dir $@)vectors.log || (cat $(dir $@)vectors.log; rm -f $@; false)
	@cat $(dir $@)vectors.log
	@grep -q "short path as the weighted stream: [1-9]" $(dir $@)vectors.log \
	  || (echo "itr_model_weights: FAIL no sample took the weighted stream"; rm -f $@; false)

$(eval $(call vtest,itr_model_weights,mk_itr_model_tb,$(ITRM_TB_F),-GREADERS=2,+vectors=vectors.txt))
build-itr_model_weights: $(BUILD)/itr_model_weights/vectors.txt

# Gates that stop before the combined correction is applied
ITRM_SHORT_CASES := \
  short:--ratio=2.4:--offset=-0.003:--phase=0.5:--pattern=1:--seed=$(ITRM_SEED_SHORT):--bits=52:--next-ratio=1.02:--next-offset=0.003:--next-phase=0.2:--next-pattern=3:--gap=52 \
  shorter:--ratio=2.4:--offset=-0.003:--phase=0.5:--pattern=1:--seed=$(ITRM_SEED_SHORTER):--bits=20:--next-ratio=1.02:--next-offset=0.003:--next-phase=0.2:--next-pattern=3:--gap=60

$(BUILD)/itr_model_short/cases.done: $(ITRM_GEN) dv/mk/itr_model.mk
	@mkdir -p $(BUILD)/itr_model_short
	@for c in $(ITRM_SHORT_CASES); do \
	  name=$${c%%:*}; args=$$(echo $${c#*:} | tr ':' ' '); \
	  echo "itr_model_short: channel case $$name"; \
	  $(PYTHON) $(ITRM_GEN) $$args --out $(BUILD)/itr_model_short/$$name > /dev/null || exit 1; \
	done
	@touch $@

$(BUILD)/itr_model_short/vectors.txt: $(BUILD)/itr_model_short/cases.done $(BUILD)/itr_model/cases.done $(ITRM_TOOL)
	$(ITRM_TOOL) --readers 1 --skip-model-checks --out $@ $(BUILD)/itr_model_short/short \
	  $(BUILD)/itr_model_short/shorter $(BUILD)/itr_model/mid

$(eval $(call vtest,itr_model_short,mk_itr_model_tb,$(ITRM_TB_F),,+vectors=vectors.txt))
build-itr_model_short: $(BUILD)/itr_model_short/vectors.txt

# Two readers with one-cycle resets, one of them inside a gate's acquisition span
$(eval $(call vtest,itr_model_reset,mk_itr_model_tb,$(ITRM_TB_F),-GREADERS=2,+vectors=vectors.txt))
build-itr_model_reset: $(BUILD)/itr_model_reset/vectors.txt

# Gates whose stop falls on each side of the frequency load and of the step, with acquisition
# gains, so that some stop one window after the step
ITRM_EDGE_CASES := \
  edge24a:--ratio=2.4:--bits=49 edge24b:--ratio=2.4:--bits=50 \
  edge24c:--ratio=2.4:--bits=69 edge24d:--ratio=2.4:--bits=70 \
  edge17a:--ratio=1.7:--bits=32 edge17b:--ratio=1.7:--bits=33 \
  edge17c:--ratio=1.7:--bits=60 edge17d:--ratio=1.7:--bits=61 \
  edge10c:--ratio=1.02:--bits=53 edge10d:--ratio=1.02:--bits=56
ITRM_EDGE_COMMON := --offset=-0.003 --phase=0.5 --pattern=1 --seed=$(ITRM_SEED_SHORT) \
  --next-ratio=1.02 --next-offset=0.003 --next-phase=0.2 --next-pattern=3 --gap=64 --acq-gains 11 2 19 3 32

$(BUILD)/itr_model_edge/cases.done: $(ITRM_GEN) dv/mk/itr_model.mk
	@mkdir -p $(BUILD)/itr_model_edge
	@for c in $(ITRM_EDGE_CASES); do \
	  name=$${c%%:*}; args=$$(echo $${c#*:} | tr ':' ' '); \
	  echo "itr_model_edge: channel case $$name"; \
	  $(PYTHON) $(ITRM_GEN) $$args $(ITRM_EDGE_COMMON) --out $(BUILD)/itr_model_edge/$$name > /dev/null || exit 1; \
	done
	@touch $@

$(BUILD)/itr_model_edge/vectors.txt: $(BUILD)/itr_model_edge/cases.done $(ITRM_TOOL)
	$(ITRM_TOOL) --readers 1 --skip-model-checks --out $@ \
	  $(addprefix $(BUILD)/itr_model_edge/,$(foreach c,$(ITRM_EDGE_CASES),$(firstword $(subst :, ,$(c)))))

$(eval $(call vtest,itr_model_edge,mk_itr_model_tb,$(ITRM_TB_F),,+vectors=vectors.txt))
build-itr_model_edge: $(BUILD)/itr_model_edge/vectors.txt

# Gates whose first four words are erased, as under an asperity, so that the fit leaves windows
# out: 1.02, 1.7 and 2.4, then random gates
ITRM_SEED_ERASED := 6141
$(BUILD)/itr_model_erased/vectors.txt: $(BUILD)/itr_model/cases.done $(ITRM_TOOL)
	@mkdir -p $(dir $@)
	$(ITRM_TOOL) --readers 1 --erase-head 4 --out $@ $(BUILD)/itr_model/low $(BUILD)/itr_model/mid \
	  $(BUILD)/itr_model/high noise:$(ITRM_SEED_ERASED):12

$(eval $(call vtest,itr_model_erased,mk_itr_model_tb,$(ITRM_TB_F),,+vectors=vectors.txt))
build-itr_model_erased: $(BUILD)/itr_model_erased/vectors.txt

# Channel gates at the smallest phase gain exponents, whose corrections push the interpolator base
# of laid instants past its upper clamp: 2.4 with -0.3% at KP 0 and 1.02 with +0.3% at KP 2
ITRM_SEED_CLAMP_HIGH := 6151
ITRM_SEED_CLAMP_LOW := 6152
ITRM_CLAMP_CASES := \
  clamp24:--ratio=2.4:--offset=-0.003:--phase=0.5:--pattern=1:--seed=$(ITRM_SEED_CLAMP_HIGH):--bits=1200:--kp=0:--ki=20 \
  clamp10:--ratio=1.02:--offset=0.003:--phase=0.5:--pattern=1:--seed=$(ITRM_SEED_CLAMP_LOW):--bits=1200:--kp=2:--ki=20

$(BUILD)/itr_model_clamp/cases.done: $(ITRM_GEN) dv/mk/itr_model.mk
	@mkdir -p $(BUILD)/itr_model_clamp
	@for c in $(ITRM_CLAMP_CASES); do \
	  name=$${c%%:*}; args=$$(echo $${c#*:} | tr ':' ' '); \
	  echo "itr_model_clamp: channel case $$name"; \
	  $(PYTHON) $(ITRM_GEN) $$args --out $(BUILD)/itr_model_clamp/$$name > /dev/null || exit 1; \
	done
	@touch $@

# Fail when no laid instant reaches the clamp, because the case would then test nothing new
$(BUILD)/itr_model_clamp/vectors.txt: $(BUILD)/itr_model_clamp/cases.done $(ITRM_TOOL)
	$(ITRM_TOOL) --readers 1 --out $@ $(BUILD)/itr_model_clamp/clamp24 $(BUILD)/itr_model_clamp/clamp10 \
	  > $(BUILD)/itr_model_clamp/vectors.log || (cat $(BUILD)/itr_model_clamp/vectors.log; rm -f $@; false)
	@cat $(BUILD)/itr_model_clamp/vectors.log
	@grep -q "base clamped at 12: [1-9]" $(BUILD)/itr_model_clamp/vectors.log \
	  || (echo "itr_model_clamp: FAIL no laid instant reached the base clamp"; rm -f $@; false)

$(eval $(call vtest,itr_model_clamp,mk_itr_model_tb,$(ITRM_TB_F),,+vectors=vectors.txt))
build-itr_model_clamp: $(BUILD)/itr_model_clamp/vectors.txt

# Gates whose markers share one beat: a stop one or two cycles before the next start at 2.4 and
# 2.0, and one-cycle gates whose start beat carries their own stop
ITRM_SEED_SHARED := 5120
ITRM_SEED_ONE_CYCLE := 5121
ITRM_SHARED_CASES := \
  shared24:--ratio=2.4:--bits=200:--next-ratio=2.4:--gap=1:--seed=$(ITRM_SEED_SHARED) \
  shared24gap2:--ratio=2.4:--bits=200:--next-ratio=2.4:--gap=2:--seed=$(ITRM_SEED_SHARED) \
  shared20:--ratio=2.0:--bits=200:--next-ratio=2.0:--gap=1:--seed=$(ITRM_SEED_SHARED) \
  one24:--ratio=2.4:--bits=3:--next-ratio=2.4:--gap=40:--seed=$(ITRM_SEED_ONE_CYCLE) \
  one20:--ratio=2.0:--bits=4:--next-ratio=2.4:--gap=40:--phase=0.1:--seed=$(ITRM_SEED_ONE_CYCLE)

$(BUILD)/itr_model_shared/cases.done: $(ITRM_GEN) dv/mk/itr_model.mk
	@mkdir -p $(BUILD)/itr_model_shared
	@for c in $(ITRM_SHARED_CASES); do \
	  name=$${c%%:*}; args=$$(echo $${c#*:} | tr ':' ' '); \
	  echo "itr_model_shared: channel case $$name"; \
	  $(PYTHON) $(ITRM_GEN) $$args --out $(BUILD)/itr_model_shared/$$name > /dev/null || exit 1; \
	done
	@touch $@

$(BUILD)/itr_model_shared/vectors.txt: $(BUILD)/itr_model_shared/cases.done $(ITRM_TOOL)
	$(ITRM_TOOL) --readers 1 --skip-model-checks --out $@ \
	  $(addprefix $(BUILD)/itr_model_shared/,$(foreach c,$(ITRM_SHARED_CASES),$(firstword $(subst :, ,$(c)))))

$(eval $(call vtest,itr_model_shared,mk_itr_model_tb,$(ITRM_TB_F),,+vectors=vectors.txt))
build-itr_model_shared: $(BUILD)/itr_model_shared/vectors.txt
