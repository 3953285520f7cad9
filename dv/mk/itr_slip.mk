# Timing loop slips on the accuracy run's sectors, bit-exact against double precision, outside CI

ITR_SLIP_BIN := $(BUILD)/model/bin/itr_slip
ITR_SLIP_DIR := $(BUILD)/itr_slip
ITR_SLIP_SNR ?= 22.5
ITR_SLIP_SECTORS ?= 8000
ITR_SLIP_CHUNK ?= 2000
ITR_SLIP_JOBS ?= 3

# ITR_SLIP_FLAGS=--fresh-noise gives every sector its own jitter and noise
ITR_SLIP_FLAGS ?=

.PHONY: itr-slip
itr-slip: $(ITR_SLIP_BIN) $(ACC_DIR)/rows_$(ITR_SLIP_SNR).txt
	@mkdir -p $(ITR_SLIP_DIR)
	@rm -f $(ITR_SLIP_DIR)/part_*.txt
	@first=0; while [ $$first -lt $(ITR_SLIP_SECTORS) ]; do echo $$first; first=$$((first + $(ITR_SLIP_CHUNK))); done \
	  | xargs -P $(ITR_SLIP_JOBS) -n 1 sh -c '\
	  count=$$(( $(ITR_SLIP_SECTORS) - $$0 )); [ $$count -gt $(ITR_SLIP_CHUNK) ] && count=$(ITR_SLIP_CHUNK); \
	  $(ITR_SLIP_BIN) --code $(ACC_CODES) code_23x152 --rows $(ACC_DIR)/rows_$(ITR_SLIP_SNR).txt \
	    --snr $(ITR_SLIP_SNR) --first $$0 --count $$count --seed $(ACC_SEED) $(ITR_SLIP_FLAGS) > $(ITR_SLIP_DIR)/part_$$0.tmp || exit 255; \
	  mv $(ITR_SLIP_DIR)/part_$$0.tmp $(ITR_SLIP_DIR)/part_$$0.txt; echo "itr-slip: sectors from $$0 done"'
	@cat $(ITR_SLIP_DIR)/part_*.txt | awk '/^sector/ { n++; f += $$7 != 0; d += $$9 != 0; x += $$11 != 0 } \
	  END { if (n != $(ITR_SLIP_SECTORS)) { print "itr-slip: FAIL " n " of $(ITR_SLIP_SECTORS) sectors"; exit 1 } \
	  print "itr-slip: " n " sectors at $(ITR_SLIP_SNR) dB, slipped: bit-exact " f ", double " d \
	    ", double on bit-exact conditioning " x }'
