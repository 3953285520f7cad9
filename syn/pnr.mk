# ASAP7 layout of one unit

include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

# LDPC decoder at the reduced size of its small unit test (Z = 16), because
# the full Z = 256 decoder is ten times what routes on these machines in one run
TOP_ldpc_small := mk_ldpc
FILES_ldpc_small := rtl/ldpc/mk_ldpc.f
ifeq ($(UNIT),ldpc_small)
export VERILOG_TOP_PARAMS = Z 16 NB_MAX 32 MB_MAX 8 NNZ_MAX 128 DEG_MAX 16
endif

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60

# Repair every violating endpoint, and fix hold with 20 ps to spare at the
# fast corner, which the clock tree's own skew eats into after routing
export TNS_END_PERCENT = 100
export HOLD_SLACK_MARGIN = 20
export SETUP_SLACK_MARGIN = 0
