# Equivalence proofs of surviving mutants, outside CI (10 to 20 minutes each)

EQY ?= eqy
EQY_MUTANTS := M10 M16

.PHONY: eqy-mutants $(addprefix eqy-,$(EQY_MUTANTS))
eqy-mutants: $(addprefix eqy-,$(EQY_MUTANTS))

# Apply the row to a copy of its file, then compare the copy with the original
$(addprefix eqy-,$(EQY_MUTANTS)): eqy-%: dv/formal/eqy/%.eqy dv/formal/eqy/apply_row.py dv/mutants/mutants.tsv
	@mkdir -p $(BUILD)/eqy_$*
	$(PYTHON) dv/formal/eqy/apply_row.py $* $(BUILD)/eqy_$*
	@echo "eqy: $* running, log in $(BUILD)/eqy_$*/eqy.log"
	@$(EQY) -f -j $(JOBS) -d $(BUILD)/eqy_$*/work $< > $(BUILD)/eqy_$*/eqy.log 2>&1; \
	  tail -4 $(BUILD)/eqy_$*/eqy.log; \
	  grep -q "DONE (PASS" $(BUILD)/eqy_$*/eqy.log || { echo "eqy: $* FAIL"; exit 1; }
	@echo "eqy: $* PASS"
