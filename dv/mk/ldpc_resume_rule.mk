# Checker test of the decoder's resume rule: illegal resumes must fail a_resume_after_done

TESTS += ldpc_resume_rule
BUILT_BY_ldpc_resume_rule := build-ldpc_resume_rule
LDPC_RULE_RUN := $(BUILD)/ldpc_resume_rule

.PHONY: build-ldpc_resume_rule run-ldpc_resume_rule test-ldpc_resume_rule
build-ldpc_resume_rule: vbuild-$(VKEY_ldpc_small) $(LDPC_RULE_RUN)/ordered.vec

$(LDPC_RULE_RUN)/ordered.vec: $(LDPC_VECTORS)
	@mkdir -p $(dir $@)
	$(LDPC_VECTORS) --random 8 32 --z 16 --out $@ --cases 1 --seed $(LDPC_SEED_SMALL_CODE) > $@.log

# Run the small decoder past its assertion failures, then compare the cycles in which the
# assertion failed with the cycles of the illegal resumes that the testbench printed
run-ldpc_resume_rule:
	@mkdir -p $(LDPC_RULE_RUN)
	cd $(LDPC_RULE_RUN) && $(abspath $(BUILD))/vbuild/$(VKEY_ldpc_small)/sim +verilator+rand+reset+2 \
	  +verilator+seed+$(SEED) +verilator+error+limit+100 +vectors=ordered.vec +resume_misuse=1 \
	  > sim.log 2>&1 || true
	@cat $(LDPC_RULE_RUN)/sim.log
	$(PYTHON) dv/tb/ldpc/resume_rule.py $(LDPC_RULE_RUN)/sim.log

test-ldpc_resume_rule: build-ldpc_resume_rule
	@$(MAKE) --no-print-directory run-ldpc_resume_rule
