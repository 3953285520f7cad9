# Planted datapath assertion bugs, run outside CI: make planted-datapath, or with
# PLANTED_ROWS="D01 D04"
PLANTED_ROWS ?=

.PHONY: planted-datapath
planted-datapath:
	@PLANTED_DIR=$(abspath $(BUILD))/planted_datapath dv/planted/run_datapath.sh $(PLANTED_ROWS)
