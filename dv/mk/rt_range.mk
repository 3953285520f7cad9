# Top-level runs at the edges of the size range, each in a configuration of its own

# Fastest zone with a budget of one sector time (4,951 cycles) per engine of the build
RANGE_ZONE = --ratio 1.02 --seed 0x1D2C --budget $(1) --sector-time 4951 --commit-time 600 --global-cost 7300

# Name, configuration, SNR, sectors, seed, first tag, iteration limit, global limit, slots, engines,
# budget, more read_chain options
define range_run
$(BUILD)/$(1)/expect.txt: $(MTOP_TOOLS) dv/mk/rt_range.mk
	@mkdir -p $(BUILD)/$(1)
	$(PYTHON) dv/gen/rt_eq_fit.py --snr $(3) --out $(BUILD)/$(1)/eq.txt
	$(PYTHON) dv/gen/rt_run.py --bin $(MTOP_BIN) --sectors $(4) --snr $(3) --seed $(5) --tag $(6) \
	  --out $(BUILD)/$(1)/run > $(BUILD)/$(1)/run.log
	$(PYTHON) dv/gen/rt_rows.py --set 0 $(call RANGE_ZONE,$(11)) --eq $(BUILD)/$(1)/eq.txt \
	  --iter-limit $(7) --global-limit $(8) --out $(BUILD)/$(1)/rows.txt
	$(MTOP_BIN)/read_chain --code dv/tests/cases/codes code_23x152 --rows $(BUILD)/$(1)/rows.txt \
	  --samples $(BUILD)/$(1)/run.samples --gates $(BUILD)/$(1)/run.gates --backend $(9) $(10) 2 \
	  --reset-lead $(MTOP_RUN_LEAD) $(12) > $$@.tmp
	@mv $$@.tmp $$@
	@tail -n 3 $$@
$(eval $(call toptest,$(1),$(2),+root=$(CURDIR) +python=$(PYTHON) +snr=$(3) +outdir=$(abspath $(BUILD)/$(1)) \
	+eq=$(abspath $(BUILD)/$(1)/eq.txt) +model=$(abspath $(BUILD)/$(1)) +held=$(MTOP_HELD_WORDS) \
	+run_lead=$(MTOP_RUN_LEAD)))
build-$(1): $(BUILD)/$(1)/expect.txt
endef

# The 48-sector throughput run at the design SNR on four engines
$(eval $(call range_run,rt_range_wide,e4s16,$(DESIGN_SNR),48,$(MTOP_SEED_THROUGHPUT),0x4800,4,2,16,4,19804))

# Back-to-back sectors at a low SNR on one engine and four slots, with the read stream held off so
# that sync marks find every slot held
RANGE_FORCED_SNR := 18
$(eval $(call range_run,rt_range_forced,e1s4,$(RANGE_FORCED_SNR),16,$(MTOP_SEED_HELD),0x1400,40,2,4,1,4951,\
	--ready 3 0 $(MTOP_HELD_WORDS)))

# Back-to-back sectors at a low SNR on four engines with a global limit of 3, where most sectors take
# global iterations, so that all four engines run one at once. At the design SNR the model never has
# more than three engines busy at once.
RANGE_GLOBAL_SNR := 18
$(eval $(call range_run,rt_range_global,e4s16,$(RANGE_GLOBAL_SNR),24,$(MTOP_SEED_THROUGHPUT),0x2400,4,3,16,4,19804))

# Search the model for a seed of the design-SNR run with all four engines in a global iteration at
# once: candidates 10,000 + 48k for k = 0 to 39, each printed with its most engines at once, up to
# the lowest with all four. None of the 40 reaches four, so no such run is registered.
RANGE_BUSY_DIR = $(BUILD)/range_wide_search
.PHONY: range-wide-search
range-wide-search: $(MTOP_TOOLS) dv/gen/range_search.py
	@mkdir -p $(RANGE_BUSY_DIR)
	$(PYTHON) dv/gen/rt_eq_fit.py --snr $(DESIGN_SNR) --out $(RANGE_BUSY_DIR)/eq.txt
	$(PYTHON) dv/gen/rt_rows.py --set 0 $(call RANGE_ZONE,19804) --eq $(RANGE_BUSY_DIR)/eq.txt \
	  --iter-limit 4 --global-limit 2 --out $(RANGE_BUSY_DIR)/rows.txt
	$(PYTHON) dv/gen/range_search.py --bin $(MTOP_BIN) --rows $(RANGE_BUSY_DIR)/rows.txt --snr $(DESIGN_SNR) \
	  --sectors 48 --first-seed 10000 --step 48 --runs 40 --tag 0x4C00 --backend 16 4 2 \
	  --reset-lead $(MTOP_RUN_LEAD) --jobs 2 --out $(RANGE_BUSY_DIR)

# The design-SNR run never has more than three engines busy at once, in the model too, so its check
# that all four engines run a global iteration at once fails (README, known issues)
KNOWN_FAIL += rt_range_wide

# The corner configurations take about as long to build as both shipped ones together, and the
# wide run alone takes longer than the rest of the tests, so their tests run under make test-range,
# outside CI
RANGE_TESTS := rt_range_wide rt_range_forced rt_range_global
TESTS := $(filter-out $(RANGE_TESTS),$(TESTS))
TOP_LEVEL_TESTS := $(filter-out $(RANGE_TESTS),$(TOP_LEVEL_TESTS))
TOP_USED := $(filter-out e4s16 e1s4,$(TOP_USED))

test-range:
	@$(MAKE) --no-print-directory -k $(addprefix test-,$(RANGE_TESTS))
