# Menkent-RDC build and verification

BUILD ?= build
JOBS ?= $(shell nproc)
SEED ?= 1

export TMPDIR := /tmp

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
SBY ?= sby
PYTHON ?= python3

SR_F := rtl/mk_channel_sr.f
TDMR_F := rtl/mk_channel_tdmr.f

# Shipped builds: file list and parameter overrides
BUILDS := sr tdmr
BUILD_sr_F := $(SR_F)
BUILD_sr_P :=
BUILD_tdmr_F := $(TDMR_F)
BUILD_tdmr_P := -GREADERS=2

VTB_FLAGS := --binary --timing --assert -j 0 -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique -CFLAGS -O1 -CFLAGS -w

# Simulate the RAM wrappers on the macro models, as synthesis maps them
RAM_MACROS ?= 0
ifeq ($(RAM_MACROS),1)
VTB_FLAGS += +define+MK_RAM_MACROS -f dv/macros/macros.f
endif

# Registries filled by the unit fragments
TESTS :=
KNOWN_FAIL :=
UNIT_LINT :=
FORMAL :=

# Verilator test: name, top module, file list, extra flags, run arguments
define vtest
TESTS += $(1)
.PHONY: build-$(1) run-$(1) test-$(1)
build-$(1):
	@mkdir -p $(BUILD)/$(1)
	$(VERILATOR) $(VTB_FLAGS) --top-module $(2) -f $(3) $(4) --Mdir $(BUILD)/$(1)/obj -o ../sim > $(BUILD)/$(1)/build.log 2>&1 || (tail -40 $(BUILD)/$(1)/build.log; false)
run-$(1):
	cd $(BUILD)/$(1) && ./sim +verilator+rand+reset+2 +verilator+seed+$(SEED) $(5)
test-$(1): build-$(1)
	@$(MAKE) --no-print-directory run-$(1)
endef

include $(sort $(wildcard dv/mk/*.mk))

# Tests that fail on a known issue listed in README, so they do not fail CI
KNOWN_FAIL +=

.PHONY: all ci lint test elab formal mutants model clean synth synth-units

all: ci

ci: lint
	@$(MAKE) --no-print-directory -j2 elab formal
	@$(MAKE) --no-print-directory test
	@$(MAKE) --no-print-directory mutants

# Lint each shipped build, then each unit not yet in the top
lint:
	@set -e; for b in $(BUILDS); do \
	  echo "lint: verilator $$b"; \
	  case $$b in sr) f=$(SR_F); p="$(BUILD_sr_P)";; tdmr) f=$(TDMR_F); p="$(BUILD_tdmr_P)";; esac; \
	  $(VERILATOR) --lint-only -Wall --top-module mk_channel -f $$f $$p syn/lint_waivers.vlt; \
	  echo "lint: slang $$b"; \
	  $(SLANG) -q --top mk_channel -f $$f $$p; \
	done
	@set -e; for u in $(UNIT_LINT); do \
	  top=$${u%%:*}; f=$${u#*:}; \
	  echo "lint: verilator $$top"; \
	  $(VERILATOR) --lint-only -Wall --top-module $$top -f $$f syn/lint_waivers.vlt; \
	  echo "lint: slang $$top"; \
	  $(SLANG) -q --top $$top -f $$f; \
	done
	@echo "lint: verible format"
	@bad=0; for f in $$(find rtl -name '*.sv' | sort); do \
	  verible-verilog-format --verify $$f > /dev/null 2>&1 || { echo "lint: not formatted: $$f"; bad=1; }; \
	done; exit $$bad
	@echo "lint: clean"

# Elaborate both builds side by side and look for latches, loops and driver faults
elab:
	@mkdir -p $(BUILD)/elab
	@$(MAKE) --no-print-directory -j2 $(addprefix elab-,$(BUILDS))
	@echo "elab: clean"

elab-%:
	@echo "elab: yosys $*"
	@$(YOSYS) -q -l $(BUILD)/elab/$*.log -p "read_slang --top mk_channel -f $(BUILD_$*_F) $(BUILD_$*_P) -DSYNTHESIS; \
	  hierarchy -check -top mk_channel; proc; flatten; opt_clean; \
	  check -assert; select -assert-none t:\$$dlatch t:\$$adlatch t:\$$sr t:\$$dlatchsr" \
	  || { echo "elab: FAIL $*"; tail -20 $(BUILD)/elab/$*.log; exit 1; }

# Run every test, keep going, and summarize
test:
	@rm -rf $(BUILD)/results && mkdir -p $(BUILD)/results
	@$(MAKE) --no-print-directory model > /dev/null
	@$(MAKE) -k --no-print-directory -j$(JOBS) $(addprefix result-,$(TESTS)) || true
	@$(PYTHON) dv/summary.py $(BUILD)/results "$(TESTS)" "$(KNOWN_FAIL)"

result-%:
	@if $(MAKE) --no-print-directory test-$* > $(BUILD)/results/$*.log 2>&1; \
	  then echo pass > $(BUILD)/results/$*.status; echo "test: PASS $*"; \
	  else echo fail > $(BUILD)/results/$*.status; echo "test: FAIL $*"; tail -25 $(BUILD)/results/$*.log; fi

# Prove every formal target, side by side
formal:
	@mkdir -p $(BUILD)/formal
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix proof-,$(basename $(notdir $(FORMAL)))) \
	  || { echo "formal: FAIL"; exit 1; }
	@echo "formal: $(words $(FORMAL)) proved"

proof-%:
	@$(SBY) -f -d $(BUILD)/formal/$* $(filter %/$*.sby,$(FORMAL)) > $(BUILD)/formal/$*.log 2>&1 || true
	@if grep -q "DONE (PASS" $(BUILD)/formal/$*.log; then echo "formal: PASS $*"; \
	  else echo "formal: FAIL $*"; tail -20 $(BUILD)/formal/$*.log; exit 1; fi

# Apply each active mutant to a copy and run its test
mutants:
	@$(PYTHON) dv/mutants/run.py --build $(BUILD)/mutants --jobs $(JOBS)

# ASAP7 synthesis outside CI: the SR build (synth) or one unit (synth-<unit>)
FLOW_HOME ?= /opt/orfs/flow
OPENROAD ?= openroad
NUM_CORES ?= $(shell nproc)
SYN_MEMORY ?= 12000000000
SYN_UNITS := ldpc det_lane sched slot commit cond itr eq frame wpath regs

# Synthesize the largest units on their own, then the rest of the channel around them
SYN_PARTS_channel := engine ldpc det det_lane slot
SYN_PARTS_engine := ldpc
SYN_PARTS_det := det_lane
SYN_COPIES_channel := engine:2 ldpc:2 det:1 det_lane:8 slot:1
SYN_COPIES_engine := ldpc:1
SYN_COPIES_det := det_lane:8

synth:
	@$(MAKE) --no-print-directory -j2 synth-ldpc synth-det_lane synth-slot
	@$(MAKE) --no-print-directory -j2 synth-engine synth-det
	@$(MAKE) --no-print-directory synth-channel

synth-units:
	@$(MAKE) --no-print-directory -k -j2 $(addprefix synth-,$(SYN_UNITS))
	@$(MAKE) --no-print-directory -k -j2 synth-engine synth-det

synth-%:
	@rm -rf $(BUILD)/syn/$* && mkdir -p $(BUILD)/syn/$*
	@echo "synth: yosys $*"
	@prlimit --as=$(SYN_MEMORY) $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk UNIT=$* WORK_HOME=$(CURDIR)/$(BUILD)/syn/$* \
	  NUM_CORES=$(NUM_CORES) $(CURDIR)/$(BUILD)/syn/$*/results/asap7/$*/base/1_2_yosys.v \
	  > $(BUILD)/syn/$*/flow.log 2>&1 \
	  || { echo "synth: FAIL $*"; tail -20 $(BUILD)/syn/$*/flow.log; exit 1; }
	@echo "synth: openroad $*"
	@UNIT=$* RUN_DIR=$(CURDIR)/$(BUILD)/syn/$* PARTS="$(SYN_PARTS_$*)" $(OPENROAD) -no_init -exit syn/timing.tcl \
	  > $(BUILD)/syn/$*/timing.log 2>&1 || { echo "synth: FAIL openroad $*"; tail -20 $(BUILD)/syn/$*/timing.log; exit 1; }
	@$(PYTHON) syn/summary.py $(BUILD)/syn/$* $(SYN_COPIES_$*)

clean:
	rm -rf $(BUILD)
