# Gate-level checks on the synthesized netlists, outside CI

FLOW_HOME ?= /opt/orfs/flow
IVERILOG ?= iverilog
VVP ?= vvp
GATE_CELLS := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_LIBS := $(FLOW_HOME)/platforms/asap7/lib/NLDM
GATE_STD_LIBS := $(addprefix $(GATE_LIBS)/asap7sc7p5t_,AO_RVT_SS_nldm_211120.lib.gz \
	INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
	SIMPLE_RVT_SS_nldm_211120.lib.gz)
GATE_MACRO_LIBS := $(wildcard $(GATE_LIBS)/fakeram*.lib $(GATE_LIBS)/fakeregfile*.lib)
GATE_X_MACROS := $(sort $(wildcard dv/macros/*.sv))
gate_netlist = $(BUILD)/syn/$(1)/results/asap7/$(1)/base/1_2_yosys.v

# Parameters each netlist was synthesized with, declared on its module so that the
# testbench's instance still elaborates, and checked against the instance
GATE_PARAMS_servo_tb := parameter int GATE_LAG = 0, parameter int STAMP_LAG = 0, parameter int FRAMES = 2
GATE_CHECK_servo_tb := GATE_LAG != 0 || STAMP_LAG != 0 || FRAMES != 2
GATE_PARAMS_wpath := parameter int Z = 256
GATE_CHECK_wpath := Z != 256
GATE_TOP_servo_tb := mk_servo
GATE_TOP_servo := mk_servo
GATE_TOP_wpath := mk_wpath
GATE_TOP_commit := mk_commit

# Rewrite a netlist in generic gates from the cells' Liberty functions, for Verilator,
# which cannot read the cell models' primitives. The macros stay as instances.
define gate_generic
$(BUILD)/gate/$(1)/netlist.v: $(call gate_netlist,$(1))
	@mkdir -p $$(dir $$@)
	@echo "gate: generic netlist of $(1)"
	@$(YOSYS) -q -l $$(dir $$@)/yosys.log -p "read_liberty -ignore_miss_func $(GATE_STD_LIBS); \
	  read_liberty -lib $(GATE_MACRO_LIBS); read_verilog $$<; hierarchy -top $(GATE_TOP_$(1)); \
	  flatten; opt_clean -purge; write_verilog -noattr $$@.raw"
	@sed -e '0,/^module $(GATE_TOP_$(1))(/s//module $(GATE_TOP_$(1)) $(if $(GATE_PARAMS_$(1)),#($(GATE_PARAMS_$(1))) )(/' \
	  $(if $(GATE_CHECK_$(1)),-e '$$$$s/^endmodule/  initial if ($(GATE_CHECK_$(1))) $$$$fatal(1, "netlist synthesized with other parameters");\nendmodule/') \
	  $$@.raw > $$@
endef
$(foreach u,servo_tb wpath commit,$(eval $(call gate_generic,$(u))))

# Servo unit tests on the netlist at the testbench's parameters (this file is read
# before servo.mk, so the list is repeated here)
GATE_SERVO_TESTS := servo_tracks servo_offsets servo_viterbi servo_missed servo_full servo_drift \
	servo_reset servo_reset_edge servo_mark
GATE_VFLAGS := $(VTB_FLAGS) -Wno-PINMISSING -Wno-IMPLICIT

$(BUILD)/gate/servo_sim/sim: $(BUILD)/gate/servo_tb/netlist.v dv/tb/servo/mk_servo_tb.sv
	@mkdir -p $(dir $@)
	@echo "gate: build the servo testbench on the netlist"
	@$(VERILATOR) $(GATE_VFLAGS) -j $(VJOBS) --top-module mk_servo_tb \
	  rtl/common/mk_pkg.sv rtl/servo/mk_servo_pkg.sv rtl/servo/mk_servo_rec_pkg.sv $< \
	  dv/tb/servo/mk_servo_tb.sv --Mdir $(dir $@)/obj -o ../sim > $(dir $@)/build.log 2>&1 \
	  || (tail -40 $(dir $@)/build.log; false)

define gate_servo_case
.PHONY: gate-$(1)
gate-$(1): $(BUILD)/gate/servo_sim/sim $(BUILD)/$(1)/wedge.samples
	@mkdir -p $(BUILD)/gate/$(1)
	@cp $(BUILD)/$(1)/wedge.* $(BUILD)/gate/$(1)/
	cd $(BUILD)/gate/$(1) && $(abspath $(BUILD))/gate/servo_sim/sim +verilator+rand+reset+2 \
	  +verilator+seed+$(SEED) +case=wedge $$(SERVO_RUN_$(1))
endef
$(foreach t,$(GATE_SERVO_TESTS),$(eval $(call gate_servo_case,$(t))))

# SR round trips with the write path and the commit unit taken from their netlists. The SNR is
# looked up when the recipe runs, because roundtrip.mk is read after this file.
GATE_TOP_TESTS := rt_write_model rt_write_read
GATE_RTL := $(BUILD)/gate/top_sr/rtl.f

$(GATE_RTL): $(TOP_DEPS)
	@mkdir -p $(dir $@)
	@sed -e 's|^-f ||' $(SR_F) | while read -r line; do \
	  case "$$line" in *.f) cat "$$line";; *) echo "$$line";; esac; done \
	  | grep -v -x -e rtl/wpath/mk_wpath.sv -e rtl/commit/mk_commit.sv > $@

$(BUILD)/gate/top_sr/sim: $(GATE_RTL) $(BUILD)/gate/wpath/netlist.v $(BUILD)/gate/commit/netlist.v $(TOP_DEPS)
	@echo "gate: build the SR top level on the write path and commit netlists"
	@$(VERILATOR) $(GATE_VFLAGS) -j $(TOP_VJOBS) --timescale 1ns/1ps --top-module mk_tb_top \
	  +incdir+dv/tb/top -f $(GATE_RTL) $(BUILD)/gate/wpath/netlist.v $(BUILD)/gate/commit/netlist.v \
	  $(GATE_X_MACROS) \
	  $(filter-out rtl/mk_channel_sr.f -f +incdir+dv/tb/top,$(shell cat $(TOP_F))) $(TOP_TESTS_SV) $(TOP_DPI) \
	  --Mdir $(dir $@)/obj -o ../sim > $(dir $@)/build.log 2>&1 \
	  || (tail -40 $(dir $@)/build.log; false)

define gate_top_case
.PHONY: gate-$(1)
gate-$(1): $(BUILD)/gate/top_sr/sim $(BUILD)/$(1)/rt_eq.txt $(BUILD)/model/bin/read_chain $(BUILD)/model/bin/wpath_vectors
	@mkdir -p $(BUILD)/gate/$(1)
	cd $(BUILD)/gate/$(1) && $(abspath $(BUILD))/gate/top_sr/sim +test=$(1) \
	  +verilator+rand+reset+2 +verilator+seed+$(SEED) +root=$(CURDIR) +python=$(PYTHON) \
	  +snr=$$(call rt_snr,$(1)) +outdir=$(abspath $(BUILD)/gate/$(1)) +eq=$(abspath $(BUILD)/$(1)/rt_eq.txt) \
	  +model_status +model_bin=$(abspath $(BUILD))/model/bin
endef
$(foreach t,$(GATE_TOP_TESTS),$(eval $(call gate_top_case,$(t))))

# Netlists in Icarus on the cell models, from unknown state through reset
GATE_X_UNITS := servo wpath commit

define gate_x_case
.PHONY: gate-x-$(1)
gate-x-$(1): $(call gate_netlist,$(1))
	@mkdir -p $(BUILD)/gate/x_$(1)
	@echo "gate: $(GATE_TOP_$(1)) netlist from unknown state in Icarus"
	@$(IVERILOG) -g2012 -o $(BUILD)/gate/x_$(1)/sim -s $(GATE_TOP_$(1))_x_tb \
	  dv/tb/gate/$(GATE_TOP_$(1))_x_tb.v $$< $(wildcard $(GATE_CELLS)/*RVT*.v) $(GATE_CELLS)/empty.v \
	  $(GATE_X_MACROS) > $(BUILD)/gate/x_$(1)/build.log 2>&1 \
	  || (tail -20 $(BUILD)/gate/x_$(1)/build.log; false)
	@cd $(BUILD)/gate/x_$(1) && $(VVP) -n sim | tee run.log
	@grep -q "^x_check: PASS" $(BUILD)/gate/x_$(1)/run.log
endef
$(foreach u,$(GATE_X_UNITS),$(eval $(call gate_x_case,$(u))))

# Write path tests on the same build, with the arguments of their RTL runs
GATE_WPATH_TESTS := write_basic write_errors write_random write_drop

define gate_wpath_case
.PHONY: gate-$(1)
gate-$(1): $(BUILD)/gate/top_sr/sim $(BUILD)/$(1)/parity_check
	@mkdir -p $(BUILD)/gate/$(1)
	cd $(BUILD)/gate/$(1) && $(abspath $(BUILD))/gate/top_sr/sim +test=$(1) \
	  +verilator+rand+reset+2 +verilator+seed+$(SEED) +codes=$$(MODELW_CODES) \
	  +parity=$(abspath $(BUILD)/$(1)/parity_check)
endef
$(foreach t,$(GATE_WPATH_TESTS),$(eval $(call gate_wpath_case,$(t))))

.PHONY: gate gate-servo gate-top gate-x gate-wpath
gate-servo: $(addprefix gate-,$(GATE_SERVO_TESTS))
gate-top: $(addprefix gate-,$(GATE_TOP_TESTS))
gate-wpath: $(addprefix gate-,$(GATE_WPATH_TESTS))
gate-x: $(addprefix gate-x-,$(GATE_X_UNITS))

# Synthesize the netlists, then run every check and stop on the first failure
gate:
	@$(MAKE) --no-print-directory synth-servo
	@$(MAKE) --no-print-directory synth-servo_tb
	@$(MAKE) --no-print-directory synth-wpath
	@$(MAKE) --no-print-directory synth-commit
	@$(MAKE) --no-print-directory gate-x
	@$(MAKE) --no-print-directory gate-servo
	@$(MAKE) --no-print-directory gate-wpath
	@$(MAKE) --no-print-directory gate-top
