# Top-level read runs checked against the model: stimulus and expectations come first

MTOP_BIN := $(BUILD)/model/bin
MTOP_TOOLS := $(MTOP_BIN)/read_chain $(MTOP_BIN)/wpath_vectors dv/gen/rt_run.py dv/gen/rt_rows.py \
	dv/gen/rt_eq_fit.py dv/gen/channel.py

# Fastest-zone back end: 4,951 cycles per sector, two engines
MTOP_ZONE := --ratio 1.02 --seed 0x1D2C --budget 9902 --sector-time 4951 --commit-time 600 --global-cost 7300

# The design SNR of the throughput target, chosen from the model (doc/spec/model.rst)
DESIGN_SNR := 19

# Cycles from the reset rise to the run's first word at the pins, for the model and the test
MTOP_RUN_LEAD := 16000

# Named seeds
MTOP_SEED_THROUGHPUT := 4800
MTOP_SEED_DEADLINE := 7000
MTOP_SEED_ZONE_WRITE := 3300
MTOP_SEED_HELD := 1100

# Read stream held off from the run's first word for nine and a half sector times, so that no sync
# mark falls near the release
MTOP_HELD_WORDS := 47443

# Name, SNR, sectors, seed, first tag, iteration limit, global limit, more read_chain options
define model_top
$(BUILD)/$(1)/expect.txt: $(MTOP_TOOLS) dv/mk/model_top.mk
	@mkdir -p $(BUILD)/$(1)
	$(PYTHON) dv/gen/rt_eq_fit.py --snr $(2) --out $(BUILD)/$(1)/eq.txt
	$(PYTHON) dv/gen/rt_run.py --bin $(MTOP_BIN) --sectors $(3) --snr $(2) --seed $(4) --tag $(5) \
	  --out $(BUILD)/$(1)/run > $(BUILD)/$(1)/run.log
	$(PYTHON) dv/gen/rt_rows.py --set 0 $(MTOP_ZONE) --eq $(BUILD)/$(1)/eq.txt --iter-limit $(6) \
	  --global-limit $(7) --out $(BUILD)/$(1)/rows.txt
	$(MTOP_BIN)/read_chain --code dv/tests/cases/codes code_23x152 --rows $(BUILD)/$(1)/rows.txt \
	  --samples $(BUILD)/$(1)/run.samples --gates $(BUILD)/$(1)/run.gates --backend 8 2 2 \
	  --reset-lead $(MTOP_RUN_LEAD) $(8) > $$@.tmp
	@mv $$@.tmp $$@
	@tail -n 2 $$@
$(eval $(call toptest,$(1),sr,+root=$(CURDIR) +python=$(PYTHON) +snr=$(2) +outdir=$(abspath $(BUILD)/$(1)) \
	+eq=$(abspath $(BUILD)/$(1)/eq.txt) +model=$(abspath $(BUILD)/$(1)) +held=$(MTOP_HELD_WORDS) \
	+run_lead=$(MTOP_RUN_LEAD)))
build-$(1): $(BUILD)/$(1)/expect.txt
endef

$(eval $(call model_top,rt_throughput,$(DESIGN_SNR),48,$(MTOP_SEED_THROUGHPUT),0x4800,4,2))
$(eval $(call model_top,rt_deadline,18,32,$(MTOP_SEED_DEADLINE),0x7000,40,2))
$(eval $(call model_top,rt_zone_write,$(DESIGN_SNR),12,$(MTOP_SEED_ZONE_WRITE),0x3300,4,2))
$(eval $(call model_top,rt_held,22,16,$(MTOP_SEED_HELD),0x1100,4,2,--ready 3 0 $(MTOP_HELD_WORDS)))

