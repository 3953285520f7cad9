# Write-side top level: the channel with an idle read path, for write and register tests

# Take the SR file list with the read path replaced by the idle one in dv/tb/wside. The read
# path's packages and shared modules stay, because the registers and the write path use them.
WSIDE_READ_F := rtl/top/mk_read_path.f
WSIDE_RTL := $(filter-out rtl/top/mk_read_path.sv,$(shell cat $(WSIDE_READ_F))) \
	$(filter-out -f $(WSIDE_READ_F),$(shell cat $(SR_F))) dv/tb/wside/mk_read_path.sv
WSIDE_TB := $(filter-out -f +incdir+% %.f dv/tb/top/mk_tb_cover.sv,$(shell cat $(TOP_F)))

# Tests compiled into this build. They also stay in the SR configuration.
WSIDE_TESTS := write_drop write_basic write_errors write_random top_loader
WSIDE_SV := $(foreach t,$(WSIDE_TESTS),dv/tb/top/tests/$(t)_tb.sv)

# Rebuild when the set of test files changes
WSIDE_LIST := $(BUILD)/top_wside/tests.list
$(shell mkdir -p $(BUILD)/top_wside; echo '$(WSIDE_SV)' | cmp -s - $(WSIDE_LIST) || echo '$(WSIDE_SV)' > $(WSIDE_LIST))

$(BUILD)/top_wside/sim: $(WSIDE_RTL) $(WSIDE_TB) $(WSIDE_SV) $(WSIDE_LIST) $(TOP_DEPS)
	@mkdir -p $(BUILD)/top_wside
	@echo "build: top-level configuration wside"
	@flock $(BUILD)/top_wside/build.lock $(call timed,$(BUILD)/top_wside/build.time) \
	  $(VERILATOR) $(VTB_FLAGS) -j $(VJOBS) --timescale 1ns/1ps \
	  --top-module mk_tb_top +incdir+dv/tb/top $(WSIDE_RTL) $(WSIDE_TB) $(WSIDE_SV) $(TOP_DPI) \
	  --Mdir $(BUILD)/top_wside/obj -o ../sim > $(BUILD)/top_wside/build.log 2>&1 \
	  || (tail -40 $(BUILD)/top_wside/build.log; false)

.PHONY: build-top-wside
build-top-wside: $(BUILD)/top_wside/sim

# Write-side test: name, test selected in the build, run arguments
define wside_test
TESTS += wside_$(1)
BUILT_BY_wside_$(1) := build-wside_$(1)
.PHONY: build-wside_$(1) run-wside_$(1) test-wside_$(1)
build-wside_$(1): build-top-wside
	@mkdir -p $(BUILD)/wside_$(1)
run-wside_$(1):
	@mkdir -p $(BUILD)/wside_$(1)
	cd $(BUILD)/wside_$(1) && $(abspath $(BUILD))/top_wside/sim +test=$(1) \
	  +verilator+rand+reset+2 +verilator+seed+$(SEED) $(2)
test-wside_$(1): build-wside_$(1)
	@$(MAKE) --no-print-directory run-wside_$(1)
endef

# Write tests against the write path model, each with its own parity tool
define wside_write_test
$(eval $(call wside_test,$(1),+codes=$(MODELW_CODES) +parity=$(abspath $(BUILD)/wside_$(1)/parity_check)))
build-wside_$(1): $(BUILD)/wside_$(1)/parity_check
$(BUILD)/wside_$(1)/parity_check: dv/model/tools/parity_check.c
	@mkdir -p $$(dir $$@)
	$(MODEL_CC) $(MODEL_CFLAGS) $$< -o $$@
endef

$(foreach t,$(filter write_%,$(WSIDE_TESTS)),$(eval $(call wside_write_test,$(t))))

# Code loader checks, refusals and resets
$(eval $(call wside_test,top_loader,+codes=$(REGS_CODES)))
