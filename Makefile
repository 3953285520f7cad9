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

# Shipped builds: file list and parameter overrides. The last three are the corners of the size
# range, linted and elaborated only.
BUILDS := sr tdmr sr_e1s4 sr_e4s16 tdmr_e4
BUILD_sr_F := $(SR_F)
BUILD_sr_P :=
BUILD_tdmr_F := $(TDMR_F)
BUILD_tdmr_P := -GREADERS=2
BUILD_sr_e1s4_F := $(SR_F)
BUILD_sr_e1s4_P := -GENGINES=1 -GSLOTS=4
BUILD_sr_e4s16_F := $(SR_F)
BUILD_sr_e4s16_P := -GENGINES=4 -GSLOTS=16
BUILD_tdmr_e4_F := $(TDMR_F)
BUILD_tdmr_e4_P := -GREADERS=2 -GENGINES=4

# Threads of one Verilator build (0 takes every core); make test passes a small number, and a
# larger one to the two top-level configurations, which every top-level test waits for
VJOBS ?= 0
TOP_VJOBS ?= $(VJOBS)

# Every generated file is compiled on its own, so that a one-line RTL change (a mutant) recompiles
# only the files it touches. An elaboration-time $fatal (a size out of range) stops the build.
# Only the code that runs in every cycle is optimized (OPT_FAST). The constructors, the random
# initial values and the settle code run once and are about a sixth of the generated code of a
# top-level configuration, so they are compiled at the compiler's default.
VTB_FLAGS := --binary --timing --assert --output-groups 0 -Wno-fatal -Wno-lint -Wno-style \
	-Werror-USERFATAL --x-assign unique --x-initial unique -MAKEFLAGS OPT_FAST=-O1 \
	-MAKEFLAGS OPT_GLOBAL=-O1 -CFLAGS -w

# Compiler cache for the Verilator builds, kept in the build folder and shared by the mutant
# copies, which pass its folder in CCACHE_DIR. Paths are taken relative to the tree, so that a copy
# hits the entries of the original. Without ccache every object is compiled afresh.
CCACHE ?= $(shell command -v ccache 2> /dev/null)
ifneq ($(CCACHE),)
CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_DIR
export OBJCACHE := $(CCACHE)
export CCACHE_BASEDIR := $(CURDIR)
export CCACHE_NOHASHDIR := 1
export CCACHE_MAXSIZE := 4G
# Verilator writes its headers just before compiling them
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
MODEL_CC ?= $(CCACHE) gcc
endif

# Simulate the RAM wrappers on the macro models, as synthesis maps them
RAM_MACROS ?= 0
ifeq ($(RAM_MACROS),1)
VTB_FLAGS += +define+MK_RAM_MACROS -f dv/macros/macros.f
endif

# Coverage builds pass their flags here, in a build folder of their own (make coverage)
COVERAGE_FLAGS ?=
VTB_FLAGS += $(COVERAGE_FLAGS)

# Registries filled by the unit fragments
TESTS :=
TOP_LEVEL_TESTS :=
KNOWN_FAIL :=
UNIT_LINT :=
FORMAL :=
FORMAL_LONG :=

# Processor time of a build or a CI stage, added to the file given, where GNU time is installed. A
# unit build runs again, and finds its sources unchanged, for every test that shares it, so its
# file holds one line per run.
timed = $(if $(wildcard /usr/bin/time),/usr/bin/time -a -o $(1) -f "%e %U %S")

# Verilator test: name, top module, file list, extra flags, run arguments. Tests with the same
# top, file list and flags share one build in $(BUILD)/vbuild (target vbuild-KEY), which Verilator
# skips when its sources are unchanged; the lock keeps two makes from building it at once.
vkey = $(2)_$(shell printf '%s' '$(3) $(4)' | md5sum | cut -c1-8)

define vtest
TESTS += $(1)
VKEY_$(1) := $(call vkey,$(1),$(2),$(3),$(4))
BUILT_BY_$(1) := build-$(1)
.PHONY: build-$(1) run-$(1) test-$(1)
build-$(1): vbuild-$$(VKEY_$(1))
	@mkdir -p $(BUILD)/$(1)
ifndef VBUILD_$$(VKEY_$(1))
VBUILD_$$(VKEY_$(1)) := 1
.PHONY: vbuild-$$(VKEY_$(1))
vbuild-$$(VKEY_$(1)):
	@mkdir -p $(BUILD)/vbuild/$$(VKEY_$(1))
	@echo "build: $(2) in vbuild/$$(VKEY_$(1))"
	@flock $(BUILD)/vbuild/$$(VKEY_$(1))/build.lock $(call timed,$(BUILD)/vbuild/$$(VKEY_$(1))/build.time) \
	  $(VERILATOR) $(VTB_FLAGS) -j $(VJOBS) --top-module $(2) -f $(3) $(4) \
	  --Mdir $(BUILD)/vbuild/$$(VKEY_$(1))/obj -o ../sim > $(BUILD)/vbuild/$$(VKEY_$(1))/build.log 2>&1 \
	  || (tail -40 $(BUILD)/vbuild/$$(VKEY_$(1))/build.log; false)
endif
run-$(1):
	cd $(BUILD)/$(1) && $(abspath $(BUILD))/vbuild/$$(VKEY_$(1))/sim +verilator+rand+reset+2 +verilator+seed+$(SEED) $(5)
test-$(1): build-$(1)
	@$(MAKE) --no-print-directory run-$(1)
endef

# Top-level testbench: one build per configuration, holding every file in dv/tb/top/tests.
# TOP_ONLY="NAME..." builds only those tests, as the mutant runner does in its copies.
TOP_F := dv/tb/top/mk_tb_top.f
TOP_TESTS_SV := $(if $(TOP_ONLY),$(wildcard $(foreach t,$(TOP_ONLY),dv/tb/top/tests/$(t)_tb.sv)),\
	$(sort $(wildcard dv/tb/top/tests/*.sv)))

# Rebuild when the set of test files changes
TOP_LIST := $(BUILD)/top_tests.list
$(shell mkdir -p $(BUILD); echo '$(TOP_TESTS_SV)' | cmp -s - $(TOP_LIST) || echo '$(TOP_TESTS_SV)' > $(TOP_LIST))
TOP_DPI := -CFLAGS -I$(CURDIR)/dv/model/include $(CURDIR)/dv/tb/top/write_model_dpi.cpp \
	$(abspath $(sort $(wildcard dv/model/src/wr_*.c)))
TOP_DEPS := Makefile $(TOP_LIST) $(shell find rtl dv/tb/top dv/model/src dv/model/include -type f)

# Extra Verilator flags of every configuration, empty except in a coverage build
TOP_EXTRA_FLAGS ?=

# Configurations: parameter overrides of mk_tb_top, and the test files of a configuration that
# holds only its own tests (TOP_SV_<config>). The corners of the size range hold one test each.
TOP_CONFIGS := sr tdmr e4s16 e1s4
TOP_P_sr :=
TOP_P_tdmr := -GREADERS=2
TOP_P_e4s16 := -GENGINES=4 -GSLOTS=16
TOP_P_e1s4 := -GENGINES=1 -GSLOTS=4
TOP_SV_e4s16 := dv/tb/top/tests/rt_range_wide_tb.sv
TOP_SV_e1s4 := dv/tb/top/tests/rt_range_forced_tb.sv
TOP_USED :=
top_sv = $(if $(TOP_SV_$(1)),$(if $(TOP_ONLY),$(filter $(TOP_SV_$(1)),$(TOP_TESTS_SV)),$(TOP_SV_$(1))),$(filter-out \
	$(foreach c,$(TOP_CONFIGS),$(TOP_SV_$(c))),$(TOP_TESTS_SV)))

# Build one configuration; the lock keeps two makes from building the same one at once. The build
# leaves the jobserver of the make that starts it (MAKEFLAGS is cleared), so that it compiles
# TOP_VJOBS files at a time whatever else that make runs.
define topconfig
.PHONY: build-top-$(1)
build-top-$(1): $(BUILD)/top_$(1)/sim
$(BUILD)/top_$(1)/sim: $(TOP_DEPS)
	@mkdir -p $(BUILD)/top_$(1)
	@echo "build: top-level configuration $(1)"
	@flock $(BUILD)/top_$(1)/build.lock env MAKEFLAGS= MFLAGS= $(call timed,$(BUILD)/top_$(1)/build.time) \
	  $(VERILATOR) $(VTB_FLAGS) -j $(TOP_VJOBS) --timescale 1ns/1ps \
	  --top-module mk_tb_top -f $(TOP_F) $(call top_sv,$(1)) $(TOP_DPI) $(TOP_P_$(1)) $(TOP_EXTRA_FLAGS) \
	  --Mdir $(BUILD)/top_$(1)/obj -o ../sim > $(BUILD)/top_$(1)/build.log 2>&1 \
	  || (tail -40 $(BUILD)/top_$(1)/build.log; false)
endef

$(foreach c,$(TOP_CONFIGS),$(eval $(call topconfig,$(c))))

# Top-level test: name, configuration, run arguments. It runs in its own folder from the
# configuration's shared simulator; add prerequisites of its folder to build-NAME.
define toptest
TESTS += $(1)
TOP_LEVEL_TESTS += $(1)
TOP_USED += $(2)
TOP_CONFIG_$(1) := $(2)
BUILT_BY_$(1) := build-$(1)
.PHONY: build-$(1) run-$(1) test-$(1)
build-$(1): build-top-$(2)
	@mkdir -p $(BUILD)/$(1)
run-$(1):
	@mkdir -p $(BUILD)/$(1)
	cd $(BUILD)/$(1) && $(abspath $(BUILD))/top_$(2)/sim +test=$(1) \
	  +verilator+rand+reset+2 +verilator+seed+$(SEED) $(3)
test-$(1): build-$(1)
	@$(MAKE) --no-print-directory run-$(1)
endef

include $(sort $(wildcard dv/mk/*.mk))

# Tests that fail on a known issue listed in README, so they do not fail CI
KNOWN_FAIL +=

.PHONY: all ci ci-lint ci-elab ci-formal ci-test ci-mutants lint test test-builds elab elab-range test-range formal \
	formal-long mutants planted model clean synth synth-units synth-tdmr synth-range pnr

all: ci

# CI runs four stages side by side: lint, elab, formal and one make test, which holds every build,
# every test and the mutants. The two top-level configurations gate the longest tests, so they
# start first, at normal priority and with their own compile jobs. The proofs and the elaboration
# run a little lower (CI_MID), because each of their steps is long and must not be left to the
# end. Lint and the unit tests fill the rest at the lowest priority (CI_LOW). The unit builds, the
# write-side build and the mutants stay at normal priority, because the mutants wait for those
# builds, and each of their test runs has a wall-clock limit. The same checks run on every
# machine, and only the job counts follow nproc.
# Each stage writes its wall-clock and processor time to $(BUILD)/ci, and the summaries and the
# stage times are repeated at the end.
CI_MID ?= nice -n 5
CI_LOW ?= nice -n 10
CI_MUTANT_JOBS ?= $(JOBS)
ci:
	@rm -rf $(BUILD)/ci $(BUILD)/mutants.log $(BUILD)/mutants.status && mkdir -p $(BUILD)/ci
	@find $(BUILD) -name build.time -delete
	@$(MAKE) --no-print-directory -k -j4 ci-test ci-formal ci-elab ci-lint; status=$$?; \
	  echo "ci: summary"; \
	  $(PYTHON) dv/summary.py $(BUILD)/results "$(TESTS)" "$(KNOWN_FAIL)" | tail -1; \
	  grep -h "^mutants: [0-9]* rows," $(BUILD)/mutants.log 2> /dev/null || echo "mutants: no summary"; \
	  $(PYTHON) dv/summary.py --stages $(BUILD); \
	  exit $$status

ci-lint:
	@$(call timed,$(BUILD)/ci/lint.time) $(CI_LOW) $(MAKE) --no-print-directory lint

ci-elab:
	@$(call timed,$(BUILD)/ci/elab.time) $(CI_MID) $(MAKE) --no-print-directory elab ELAB_JOBS=1

ci-formal:
	@$(call timed,$(BUILD)/ci/formal.time) $(CI_MID) $(MAKE) --no-print-directory formal

ci-test:
	@$(call timed,$(BUILD)/ci/test.time) $(MAKE) --no-print-directory test TEST_WITH=ci-mutants \
	  MUTANT_JOBS=$(CI_MUTANT_JOBS) LOW_NICE="$(CI_LOW)"; status=$$?; \
	  mutants=$$(cat $(BUILD)/mutants.status 2> /dev/null || echo 1); \
	  [ $$status -eq 0 ] && [ "$$mutants" = 0 ]

# Lint each shipped build, each unit not yet in the top and the formatting, side by side
UNIT_TOPS := $(foreach u,$(UNIT_LINT),$(firstword $(subst :, ,$(u))))
$(foreach u,$(UNIT_LINT),$(eval UNIT_F_$(firstword $(subst :, ,$(u))) := $(lastword $(subst :, ,$(u)))))
LINT_JOBS := $(addprefix lint-build-,$(BUILDS)) $(addprefix lint-unit-,$(UNIT_TOPS)) lint-format

lint:
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(LINT_JOBS) || { echo "lint: FAIL"; exit 1; }
	@echo "lint: clean"

lint-build-%:
	@echo "lint: verilator $*"
	@$(VERILATOR) --lint-only -Wall --top-module mk_channel -f $(BUILD_$*_F) $(BUILD_$*_P) syn/lint_waivers.vlt
	@echo "lint: slang $*"
	@$(SLANG) -q --top mk_channel -f $(BUILD_$*_F) $(BUILD_$*_P)

lint-unit-%:
	@echo "lint: verilator $*"
	@$(VERILATOR) --lint-only -Wall --top-module $* -f $(UNIT_F_$*) syn/lint_waivers.vlt
	@echo "lint: slang $*"
	@$(SLANG) -q --top $* -f $(UNIT_F_$*)

lint-format:
	@echo "lint: verible format"
	@bad=0; for f in $$(find rtl -name '*.sv' | sort); do \
	  verible-verilog-format --verify $$f > /dev/null 2>&1 || { echo "lint: not formatted: $$f"; bad=1; }; \
	done; exit $$bad

# Elaborate every shipped build, the corners of the size range included, and look for latches,
# loops and driver faults. Unpacked arrays outside the RAM wrappers are read as registers
# (--no-implicit-memories), as synthesis maps them. Read as memories, every element write in a loop
# became a multiplexer over the whole array, and the check pass then took up to 22 minutes and
# over 6 GB for a corner. The wrapper arrays carry a ram_style attribute and stay memories. The
# four-engine corners still need close to 6 GB each, so the builds run one at a time by default.
ELAB_JOBS ?= 1
ELAB_BUILDS := $(BUILDS)
RANGE_BUILDS := sr_e1s4 sr_e4s16 tdmr_e4
elab:
	@mkdir -p $(BUILD)/elab
	@$(MAKE) --no-print-directory -k -j$(ELAB_JOBS) $(addprefix elab-,$(ELAB_BUILDS))
	@echo "elab: clean"

# Elaborate the corners alone, one at a time
elab-range:
	@mkdir -p $(BUILD)/elab
	@$(MAKE) --no-print-directory -k -j1 $(addprefix elab-,$(RANGE_BUILDS))
	@echo "elab: clean"

elab-%:
	@mkdir -p $(BUILD)/elab
	@echo "elab: yosys $*"
	@$(YOSYS) -q -l $(BUILD)/elab/$*.log -p "read_slang --no-implicit-memories --top mk_channel \
	  -f $(BUILD_$*_F) $(BUILD_$*_P) -DSYNTHESIS; \
	  hierarchy -check -top mk_channel; proc; flatten; opt_clean; \
	  check -assert; select -assert-none t:\$$dlatch t:\$$adlatch t:\$$sr t:\$$dlatchsr" \
	  || { echo "elab: FAIL $*"; tail -20 $(BUILD)/elab/$*.log; exit 1; }

# Run every test, keep going, and summarize. One make holds every build as an order-only
# prerequisite of the results, so that unit tests build and run while the top-level
# configurations build. The top-level configurations start first, and each takes a job slot of
# its own beside the JOBS slots of everything else, because it compiles TEST_TOP_VJOBS files at a
# time outside the jobserver. The tests in TEST_FIRST start next because they run longest, then the
# other top-level tests. TEST_WITH names further targets for the same make, such as the mutants
# of make ci, which wait for the builds outside the top-level configurations (UNIT_BUILDS). They
# come after the top-level tests among the goals, because make fills free slots in the order of the
# goals, and the mutants' prerequisites would otherwise queue every unit build ahead of the test
# data of the longest tests.
# LOW_NICE runs the unit and write-side tests at a lower priority.
TEST_VJOBS ?= 2
TEST_TOP_VJOBS ?= $(JOBS)
TEST_TOP := $(sort $(TOP_USED))
TEST_SLOTS := $(shell echo $$(( $(JOBS) + $(words $(TEST_TOP)) )))
LOW_NICE ?=
TEST_FIRST ?= rt_range_wide rt_throughput rt_deadline rt_range_forced write_errors write_random write_basic top_loader rec_b2b \
	rt_false_sync rt_held rec_reset rec_redecode rt_zone_write rt_write_read rt_adapt_rules top_regmap rt_held_full rt_global_limit
TEST_ORDER := $(filter $(TEST_FIRST),$(TESTS)) $(filter-out $(TEST_FIRST),$(TOP_LEVEL_TESTS)) \
	$(filter-out $(TEST_FIRST) $(TOP_LEVEL_TESTS),$(TESTS))
$(foreach t,$(TESTS),$(eval result-$(t): | $(BUILT_BY_$(t))))
UNIT_BUILDS = $(foreach t,$(filter-out $(TOP_LEVEL_TESTS),$(TEST_ORDER)),$(BUILT_BY_$(t)))
TEST_WITH ?=

# Run the mutants inside make test once every unit build is done
ci-mutants: | $(UNIT_BUILDS)
	@mkdir -p $(BUILD)/ci
	@$(call timed,$(BUILD)/ci/mutants.time) $(MAKE) --no-print-directory mutants TOP_VJOBS=$(VJOBS) || true

test:
	@rm -rf $(BUILD)/results && mkdir -p $(BUILD)/results
	@$(MAKE) --no-print-directory -j$(JOBS) model > /dev/null
	@$(MAKE) -k --no-print-directory -j$(TEST_SLOTS) VJOBS=$(TEST_VJOBS) TOP_VJOBS=$(TEST_TOP_VJOBS) \
	  $(addprefix build-top-,$(TEST_TOP)) $(addprefix result-,$(filter $(TOP_LEVEL_TESTS),$(TEST_ORDER))) \
	  $(TEST_WITH) $(addprefix result-,$(filter-out $(TOP_LEVEL_TESTS),$(TEST_ORDER))) || true
	@$(PYTHON) dv/summary.py $(BUILD)/results "$(TESTS)" "$(KNOWN_FAIL)"

# Every build of the tests, without running them
test-builds:
	@$(MAKE) --no-print-directory -j$(JOBS) model > /dev/null
	@$(MAKE) -k --no-print-directory -j$(TEST_SLOTS) VJOBS=$(TEST_VJOBS) TOP_VJOBS=$(TEST_TOP_VJOBS) \
	  $(addprefix build-top-,$(TEST_TOP)) $(foreach t,$(TEST_ORDER),$(BUILT_BY_$(t)))

# Each result line gives the test's wall-clock seconds, so that TEST_FIRST can follow measured times
result-%:
	@start=$$(date +%s); \
	  if $(if $(filter $*,$(TOP_LEVEL_TESTS)),,$(LOW_NICE)) $(MAKE) --no-print-directory test-$* > $(BUILD)/results/$*.log 2>&1; \
	  then echo pass > $(BUILD)/results/$*.status; echo "test: PASS $* in $$(( $$(date +%s) - start )) s"; \
	  else echo fail > $(BUILD)/results/$*.status; echo "test: FAIL $* in $$(( $$(date +%s) - start )) s"; \
	  tail -25 $(BUILD)/results/$*.log; fi

# Prove every formal target, side by side, the longest first
FORMAL_FIRST := sched_e2 sched_e3 sched_e1 elastic ldpc_hazard_cover
FORMAL_NAMES := $(basename $(notdir $(FORMAL)))
formal:
	@mkdir -p $(BUILD)/formal
	@$(MAKE) --no-print-directory -k -j$(JOBS) \
	  $(addprefix proof-,$(filter $(FORMAL_FIRST),$(FORMAL_NAMES)) $(filter-out $(FORMAL_FIRST),$(FORMAL_NAMES))) \
	  || { echo "formal: FAIL"; exit 1; }
	@echo "formal: $(words $(FORMAL)) proved"

# Prove the bounded proofs that are too long for CI, outside it
formal-long:
	@mkdir -p $(BUILD)/formal
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix proof-,$(basename $(notdir $(FORMAL_LONG)))) \
	  || { echo "formal: FAIL"; exit 1; }
	@echo "formal: $(words $(FORMAL_LONG)) proved"

proof-%:
	@mkdir -p $(BUILD)/formal
	@$(SBY) -f -d $(BUILD)/formal/$* $(filter %/$*.sby,$(FORMAL) $(FORMAL_LONG)) > $(BUILD)/formal/$*.log 2>&1 || true
	@$(PYTHON) dv/formal/report.py $* $(filter %/$*.sby,$(FORMAL) $(FORMAL_LONG)) $(BUILD)/formal/$*.log \
	  || { tail -20 $(BUILD)/formal/$*.log; exit 1; }

# Classify every mutant row by its tests or its proof; the log keeps the counts for make ci
MUTANT_JOBS ?= $(JOBS)
mutants:
	@mkdir -p $(BUILD)
	@{ $(PYTHON) dv/mutants/run.py --build $(BUILD)/mutants --jobs $(MUTANT_JOBS); echo $$? > $(BUILD)/mutants.status; } \
	  | tee $(BUILD)/mutants.log
	@exit $$(cat $(BUILD)/mutants.status)

# Apply each planted bug of dv/planted to a copy and check that its assertion fails, outside CI
PLANTED_JOBS ?= 2
planted:
	@$(PYTHON) dv/planted/run.py --build $(BUILD)/planted --jobs $(PLANTED_JOBS)

# ASAP7 synthesis outside CI: the SR build (synth), the TDMR build (synth-tdmr), the largest
# corner of the size range (synth-range) or one unit (synth-<unit>)
FLOW_HOME ?= /opt/orfs/flow
OPENROAD ?= openroad
NUM_CORES ?= $(shell nproc)
SYN_MEMORY ?= 12000000000
SYN_JOBS ?= 2
SYN_UNITS := ldpc det_lane det_sub sched slot commit cond itr eq frame wpath regs servo

# Every block that repeats is synthesized once, and the run above it takes it as one cell of
# the boundary model that its own run writes. A run times its own logic and the paths between
# its logic and the ports of its parts.
SYN_MODEL_UNITS := ldpc det_lane det_sub det slot engine slot_tdmr engine_tdmr slot_e4s16 engine_s16
SYN_MODELS_det := det_lane det_sub
SYN_MODELS_engine := ldpc det
SYN_MODELS_channel := engine det slot
SYN_COPIES_det := det_lane:8 det_sub:8
SYN_COPIES_engine := ldpc:1 det:1 det_lane:8 det_sub:8
SYN_COPIES_channel := engine:2 ldpc:2 det:3 det_lane:24 det_sub:24 slot:1

# The TDMR build and the largest corner of the size range (four engines, 16 slots) take the
# decoder and the detector from the SR runs, so make synth must have run in the same build
# folder. Their own slot store and engine carry the second reader's samples (TDMR) or a record
# number one bit wider (32 records).
SYN_MODELS_engine_tdmr := ldpc det
SYN_MODELS_channel_tdmr := engine_tdmr det slot_tdmr
SYN_COPIES_engine_tdmr := ldpc:1 det:1 det_lane:8 det_sub:8
SYN_COPIES_channel_tdmr := engine_tdmr:2 ldpc:2 det:3 det_lane:24 det_sub:24 slot_tdmr:1
SYN_MODELS_engine_s16 := ldpc det
SYN_MODELS_channel_e4s16 := engine_s16 det slot_e4s16
SYN_COPIES_engine_s16 := ldpc:1 det:1 det_lane:8 det_sub:8
SYN_COPIES_channel_e4s16 := engine_s16:4 ldpc:4 det:5 det_lane:40 det_sub:40 slot_e4s16:1

synth:
	@$(MAKE) --no-print-directory -j$(SYN_JOBS) synth-ldpc synth-det_lane synth-det_sub synth-slot
	@$(MAKE) --no-print-directory synth-det
	@$(MAKE) --no-print-directory synth-engine
	@$(MAKE) --no-print-directory synth-channel

synth-tdmr:
	@$(MAKE) --no-print-directory -j$(SYN_JOBS) synth-slot_tdmr synth-engine_tdmr
	@$(MAKE) --no-print-directory synth-channel_tdmr

synth-range:
	@$(MAKE) --no-print-directory -j$(SYN_JOBS) synth-slot_e4s16 synth-engine_s16
	@$(MAKE) --no-print-directory synth-channel_e4s16

synth-units:
	@$(MAKE) --no-print-directory -k -j$(SYN_JOBS) $(addprefix synth-,$(SYN_UNITS))
	@$(MAKE) --no-print-directory -k synth-det
	@$(MAKE) --no-print-directory -k synth-engine

# Record the wall and processor time of each step in the run's times.txt
SYN_TIME = /usr/bin/time -a -o $(BUILD)/syn/$*/times.txt -f "$(1) wall_s %e user_s %U system_s %S max_rss_kb %M"

synth-%:
	@rm -rf $(BUILD)/syn/$* && mkdir -p $(BUILD)/syn/$*
	@echo "synth: yosys $*"
	@$(call SYN_TIME,yosys) prlimit --as=$(SYN_MEMORY) $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk UNIT=$* WORK_HOME=$(CURDIR)/$(BUILD)/syn/$* \
	  NUM_CORES=$(NUM_CORES) $(CURDIR)/$(BUILD)/syn/$*/results/asap7/$*/base/1_2_yosys.v \
	  > $(BUILD)/syn/$*/flow.log 2>&1 \
	  || { echo "synth: FAIL $*"; tail -20 $(BUILD)/syn/$*/flow.log; exit 1; }
	@echo "synth: openroad $*"
	@UNIT=$* RUN_DIR=$(CURDIR)/$(BUILD)/syn/$* MODELS="$(SYN_MODELS_$*)" \
	  WRITE_MODEL="$(filter $*,$(SYN_MODEL_UNITS))" $(call SYN_TIME,openroad) prlimit --as=$(SYN_MEMORY) \
	  $(OPENROAD) -threads $(NUM_CORES) -no_init -exit syn/timing.tcl \
	  > $(BUILD)/syn/$*/timing.log 2>&1 || { echo "synth: FAIL openroad $*"; tail -20 $(BUILD)/syn/$*/timing.log; exit 1; }
	@$(PYTHON) syn/summary.py $(BUILD)/syn/$* $(SYN_COPIES_$*)
	@sed 's/^/synth: $* /' $(BUILD)/syn/$*/times.txt

# ASAP7 layout outside CI: every target (pnr), some (pnr UNIT="<unit> ...") or one (pnr-<unit>).
# Every target runs even after one fails, the largest first, PNR_JOBS at a time. The run fails
# when a target fails or while PNR_NOT_LAID_OUT names a module whose own logic no target lays out.
PNR_UNITS := wpath det_adapt_weight ldpc_small servo regs engine_update eq_fir4 cond sched det_feed \
	frame commit det_llr recovery read_area det_fwd det_bwd itr_track itr_nco itr_elastic det_sched gates
PNR_NOT_LAID_OUT := mk_slot_store mk_itr mk_itr_est mk_itr_interp mk_eq mk_eq_lms mk_det mk_det_bmu \
	mk_det_bm_lane mk_det_sub mk_det_adapt mk_det_adapt_grad mk_engine mk_engine_pass mk_read_line \
	mk_read_back mk_read_path mk_channel
PNR_CORES ?= 4
PNR_JOBS ?= 1
PNR_RUN := $(if $(filter command line environment,$(origin UNIT)),$(UNIT),$(PNR_UNITS))
PNR_GAPS := $(if $(filter command line environment,$(origin UNIT)),,$(PNR_NOT_LAID_OUT))

pnr:
	@status=0; $(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-,$(PNR_RUN)) || status=1; \
	for unit in $(PNR_RUN); do \
	  echo "pnr: $$unit $$(grep -s '^result' $(BUILD)/pnr/$$unit/pnr.txt || echo 'result FAIL, no summary')"; \
	done; \
	for module in $(PNR_GAPS); do echo "pnr: $$module result FAIL, not laid out"; status=1; done; \
	exit $$status

pnr-%:
	@rm -rf $(BUILD)/pnr/$* && mkdir -p $(BUILD)/pnr/$*
	@echo "pnr: flow $* on $(PNR_CORES) cores"
	@MK_LAYOUT=1 $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/pnr.mk UNIT=$* WORK_HOME=$(CURDIR)/$(BUILD)/pnr/$* \
	  NUM_CORES=$(PNR_CORES) > $(BUILD)/pnr/$*/flow.log 2>&1 \
	  || { echo "pnr: FAIL $*"; tail -20 $(BUILD)/pnr/$*/flow.log; exit 1; }
	@FLOW_HOME=$(FLOW_HOME) $(PYTHON) syn/pnr_report.py $(BUILD)/pnr/$*

clean:
	rm -rf $(BUILD)
