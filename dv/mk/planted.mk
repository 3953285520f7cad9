# Planted assertion bugs, run outside CI: make planted, or make planted PLANTED_ROWS="P01 P04"
PLANTED_ROWS ?=

.PHONY: planted
planted:
	@PLANTED_DIR=$(abspath $(BUILD))/planted dv/planted/run.sh $(PLANTED_ROWS)
