# Whole-chain accuracy: bit-exact chain against the double-precision chain, outside CI

ACC_DIR := $(BUILD)/accuracy
ACC_BIN := $(BUILD)/model/bin/accuracy
ACC_CODES := dv/tests/cases/codes

# Named seed: sector i uses ACC_SEED + i at every point and in both paths
ACC_SEED := 1000

# Timing loop gains of the zone description below a ratio of 1.35 (KP, KP_FRAC, KI, KI_FRAC), then
# the acquisition pair and its length (KP_ACQ, KP_ACQ_FRAC, KI_ACQ, KI_ACQ_FRAC, ACQ_LEN)
ACC_TIMING_GAINS := 12 1 21 3
ACC_ACQ_GAINS := 12 3 19 3 16

# Size, grid and parallel processes
ACC_SECTORS ?= 2000
ACC_CHUNK ?= 500
ACC_JOBS ?= 3
ACC_FAILURE := 0.01
ACC_LIMIT := 0.25
# Grid of each code, inner points first; the run alternates the codes point by point, so a run cut short
# loses the outer points of both
ACC_SNR_23 ?= 20.5 21.0 20.0 21.5 19.5 22.0
ACC_SNR_17 ?= 20.5 21.0 20.0 21.5 19.5 22.0

# Result folders; ACC_ONLY=double reruns the double-precision chain alone into its own folder, and the
# merge takes each chain's outcome from the last folder that gives it
ACC_ONLY ?=
ACC_PARTS ?= $(ACC_DIR)/parts
ACC_MERGE_DIRS ?= $(ACC_PARTS)
acc_only_flag = $(if $(filter double,$(ACC_ONLY)),--double-only)

# Points around each crossing for the failures by kind
ACC_KIND_SNR_23 ?= 21.0 21.5
ACC_KIND_SNR_17 ?= 20.5 21.0
ACC_KIND_DIR ?= $(ACC_DIR)/kinds

.PHONY: accuracy accuracy-check accuracy-run accuracy-merge accuracy-kinds

# Zone rows of every point: round-trip rows with the equalizer and detector fitted at its SNR
define acc_rows
$(ACC_DIR)/rows_$(1).txt: dv/gen/rt_eq_fit.py dv/gen/rt_rows.py dv/mk/accuracy.mk
	@mkdir -p $(ACC_DIR)
	$(PYTHON) dv/gen/rt_eq_fit.py --snr $(1) --out $(ACC_DIR)/eq_$(1).txt
	$(PYTHON) dv/gen/rt_rows.py --set 0 --ratio 1.02 --seed 0x1D2C --iter-limit 4 --global-limit 1 \
	  --timing-gains $(ACC_TIMING_GAINS) --acq-gains $(ACC_ACQ_GAINS) \
	  --eq $(ACC_DIR)/eq_$(1).txt --out $$@
endef
$(foreach snr,$(sort $(ACC_SNR_23) $(ACC_SNR_17) $(ACC_KIND_SNR_23) $(ACC_KIND_SNR_17) 30.0),$(eval $(call acc_rows,$(snr))))

ACC_POINTS_MAX := $(words $(ACC_SNR_23) $(ACC_SNR_17))
ACC_ROWS := $(foreach snr,$(sort $(ACC_SNR_23) $(ACC_SNR_17)),$(ACC_DIR)/rows_$(snr).txt)

# Check the double-precision stages, and require every sector at 30 dB from both chains
accuracy-check: $(ACC_BIN) $(ACC_DIR)/rows_30.0.txt
	@set -e; for code in 23 17; do \
	  $(ACC_BIN) --code $(ACC_CODES) code_$${code}x152 --check | tee $(ACC_DIR)/check_$$code.log; \
	  grep -q "^PASS: 0" $(ACC_DIR)/check_$$code.log; \
	  $(ACC_BIN) --code $(ACC_CODES) code_$${code}x152 --rows $(ACC_DIR)/rows_30.0.txt --snr 30 --first 0 \
	    --count 10 --seed $(ACC_SEED) --require-ok; \
	done
	@echo "accuracy-check: PASS"

# Run every chunk of every point of both codes, at most ACC_JOBS at a time
accuracy-run: $(ACC_BIN) $(ACC_ROWS)
	@mkdir -p $(ACC_PARTS)
	@rm -f $(ACC_PARTS)/*.txt
	@for index in $$(seq 1 $(ACC_POINTS_MAX)); do \
	  for code in 23 17; do \
	    snrs="$(ACC_SNR_23)"; [ $$code = 17 ] && snrs="$(ACC_SNR_17)"; \
	    snr=$$(echo $$snrs | awk -v field=$$index '{ print $$field }'); [ -n "$$snr" ] || continue; \
	    first=0; while [ $$first -lt $(ACC_SECTORS) ]; do \
	      echo $$code $$snr $$first; first=$$((first + $(ACC_CHUNK))); \
	    done; \
	  done; \
	done | xargs -P $(ACC_JOBS) -n 3 sh -c '\
	  out=$(ACC_PARTS)/code$$0_snr$$1_from$$2.txt; \
	  count=$$(( $(ACC_SECTORS) - $$2 )); [ $$count -gt $(ACC_CHUNK) ] && count=$(ACC_CHUNK); \
	  $(ACC_BIN) --code $(ACC_CODES) code_$${0}x152 --rows $(ACC_DIR)/rows_$$1.txt --snr $$1 \
	    --first $$2 --count $$count --seed $(ACC_SEED) $(acc_only_flag) > $$out.tmp || { echo "accuracy: FAIL code $$0 SNR $$1"; exit 255; }; \
	  mv $$out.tmp $$out; \
	  echo "accuracy: code $${0}x152 SNR $$1 sectors $$2 to $$(( $$2 + count - 1 )) done"'

# Crossings and gap of each code from the result files
accuracy-merge: $(ACC_BIN)
	@set -e; for code in 23 17; do \
	  echo "accuracy: code $${code}x152"; \
	  $(ACC_BIN) merge $(ACC_FAILURE) $(ACC_LIMIT) $(ACC_SECTORS) \
	    $(foreach dir,$(ACC_MERGE_DIRS),$(dir)/code$${code}_*.txt) \
	    | tee $(ACC_DIR)/gap_$$code.log; \
	done
	@grep -q "^PASS: 0" $(ACC_DIR)/gap_23.log && grep -q "^PASS: 0" $(ACC_DIR)/gap_17.log

accuracy:
	@$(MAKE) --no-print-directory accuracy-check
	@$(MAKE) --no-print-directory accuracy-run
	@$(MAKE) --no-print-directory accuracy-merge

# Failures by kind at the points around each crossing, both chains, from verbose runs
ACC_KIND_ROWS := $(foreach snr,$(sort $(ACC_KIND_SNR_23) $(ACC_KIND_SNR_17)),$(ACC_DIR)/rows_$(snr).txt)

accuracy-kinds: $(ACC_BIN) $(ACC_KIND_ROWS)
	@mkdir -p $(ACC_KIND_DIR)
	@rm -f $(ACC_KIND_DIR)/*.txt
	@for code in 23 17; do \
	  snrs="$(ACC_KIND_SNR_23)"; [ $$code = 17 ] && snrs="$(ACC_KIND_SNR_17)"; \
	  for snr in $$snrs; do \
	    first=0; while [ $$first -lt $(ACC_SECTORS) ]; do \
	      echo $$code $$snr $$first; first=$$((first + $(ACC_CHUNK))); \
	    done; \
	  done; \
	done | xargs -P $(ACC_JOBS) -n 3 sh -c '\
	  out=$(ACC_KIND_DIR)/code$$0_snr$$1_from$$2.txt; \
	  count=$$(( $(ACC_SECTORS) - $$2 )); [ $$count -gt $(ACC_CHUNK) ] && count=$(ACC_CHUNK); \
	  $(ACC_BIN) --code $(ACC_CODES) code_$${0}x152 --rows $(ACC_DIR)/rows_$$1.txt --snr $$1 \
	    --first $$2 --count $$count --seed $(ACC_SEED) --verbose > $$out.tmp || { echo "accuracy: FAIL code $$0 SNR $$1"; exit 255; }; \
	  mv $$out.tmp $$out; \
	  echo "accuracy: code $${0}x152 SNR $$1 sectors $$2 to $$(( $$2 + count - 1 )) done"'
	@set -e; for code in 23 17; do \
	  echo "accuracy: failures by kind, code $${code}x152"; \
	  $(ACC_BIN) kinds $(ACC_SECTORS) $(ACC_KIND_DIR)/code$${code}_*.txt | tee $(ACC_KIND_DIR)/kinds_$$code.log; \
	done
	@grep -q "^PASS: 0" $(ACC_KIND_DIR)/kinds_23.log && grep -q "^PASS: 0" $(ACC_KIND_DIR)/kinds_17.log
