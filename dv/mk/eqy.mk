# Equivalence proofs of surviving mutants, run by make mutants for every row of equivalent.txt

EQY ?= eqy
PROOF_JOBS ?= 2
EQY_MUTANTS := M02 M10 M16 M32

.PHONY: eqy-mutants $(addprefix eqy-,$(EQY_MUTANTS))
eqy-mutants: $(addprefix eqy-,$(EQY_MUTANTS))

# Apply the row to a copy of its file, point the script at the copy, then compare it with the original
$(addprefix eqy-,$(EQY_MUTANTS)): eqy-%: dv/formal/eqy/%.eqy dv/formal/eqy/apply_row.py dv/mutants/mutants.tsv
	@rm -rf $(BUILD)/eqy_$*
	@mkdir -p $(BUILD)/eqy_$*
	$(PYTHON) dv/formal/eqy/apply_row.py $* $(BUILD)/eqy_$*
	@sed 's#build/eqy_$*/#$(BUILD)/eqy_$*/#g' $< > $(BUILD)/eqy_$*/$*.eqy
	@echo "eqy: $* running, log in $(BUILD)/eqy_$*/eqy.log"
	@start=$$(date +%s); \
	  $(EQY) -f -j $(PROOF_JOBS) -d $(BUILD)/eqy_$*/work $(BUILD)/eqy_$*/$*.eqy > $(BUILD)/eqy_$*/eqy.log 2>&1; \
	  echo "eqy: $* took $$(( $$(date +%s) - start )) s"; \
	  tail -4 $(BUILD)/eqy_$*/eqy.log; \
	  grep -q "DONE (PASS" $(BUILD)/eqy_$*/eqy.log || { echo "eqy: $* FAIL"; exit 1; }
	@echo "eqy: $* PASS"

# Sequential miters of surviving mutants: the mutant copy is renamed and run beside the original
# with equal inputs, and every handshake and valid payload must match from reset. Each row's .sby
# file names its engine and its induction depth.
MITER_MUTANTS := M06 M21 M22 M24 M47

.PHONY: miter-mutants $(addprefix miter-,$(MITER_MUTANTS))
miter-mutants: $(addprefix miter-,$(MITER_MUTANTS))

$(addprefix miter-,$(MITER_MUTANTS)): miter-%: dv/formal/eqy/%.sby dv/formal/eqy/apply_row.py dv/mutants/mutants.tsv
	@rm -rf $(BUILD)/miter_$*
	@mkdir -p $(BUILD)/miter_$*
	$(PYTHON) dv/formal/eqy/apply_row.py $* $(BUILD)/miter_$*
	@set -e; for f in $(BUILD)/miter_$*/mk_*.sv; do \
	  case $$f in *_mutant.sv) continue;; esac; \
	  name=$$(basename $$f .sv); \
	  sed "s/^module $$name\b/module $${name}_mutant/" $$f > $(BUILD)/miter_$*/$${name}_mutant.sv; \
	done
	@sed 's#build/miter_$*/#$(abspath $(BUILD))/miter_$*/#g' $< > $(BUILD)/miter_$*/$*.sby
	@echo "miter: $* running, log in $(BUILD)/miter_$*/sby.log"
	@start=$$(date +%s); \
	  $(SBY) -f -d $(BUILD)/miter_$*/work $(BUILD)/miter_$*/$*.sby > $(BUILD)/miter_$*/sby.log 2>&1; \
	  echo "miter: $* took $$(( $$(date +%s) - start )) s"; \
	  tail -4 $(BUILD)/miter_$*/sby.log; \
	  grep -q "DONE (PASS" $(BUILD)/miter_$*/sby.log || { echo "miter: $* FAIL"; exit 1; }
	@echo "miter: $* PASS"
