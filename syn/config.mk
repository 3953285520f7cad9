# ASAP7 synthesis of the SR build or of one unit

export PLATFORM = asap7
export REPO_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# Unit top modules and file lists
UNIT ?= channel
TOP_channel := mk_channel
FILES_channel := rtl/mk_channel_sr.f
TOP_read := mk_read_path
FILES_read := rtl/top/mk_read_path.f
TOP_engine := mk_engine
FILES_engine := rtl/engine/mk_engine.f
TOP_ldpc := mk_ldpc
FILES_ldpc := rtl/ldpc/mk_ldpc.f
TOP_det := mk_det
FILES_det := rtl/det/mk_det.f
TOP_det_lane := mk_det_bm_lane
FILES_det_lane := rtl/det/mk_det.f
TOP_det_sub := mk_det_sub
FILES_det_sub := rtl/det/mk_det.f
TOP_sched := mk_sched
FILES_sched := rtl/sched/mk_sched.f
TOP_slot := mk_slot_store
FILES_slot := rtl/slot/mk_slot_store.f
TOP_commit := mk_commit
FILES_commit := rtl/commit/mk_commit.f
TOP_cond := mk_cond
FILES_cond := rtl/cond/mk_cond.f
TOP_itr := mk_itr
FILES_itr := rtl/itr/mk_itr.f
TOP_itr_tdmr := mk_itr
FILES_itr_tdmr := rtl/itr/mk_itr.f
TOP_eq := mk_eq
FILES_eq := rtl/eq/mk_eq.f
TOP_frame := mk_frame
FILES_frame := rtl/frame/mk_frame.f
TOP_wpath := mk_wpath
FILES_wpath := rtl/wpath/mk_wpath.f
TOP_regs := mk_regs
FILES_regs := rtl/regs/mk_regs.f
TOP_servo := mk_servo
FILES_servo := rtl/servo/mk_servo.f

# Timing recovery of the TDMR build
ifeq ($(UNIT),itr_tdmr)
export VERILOG_TOP_PARAMS = READERS 2
endif

# Servo demodulator at the parameters of its unit testbench, for the
# gate-level check
TOP_servo_tb := mk_servo
FILES_servo_tb := rtl/servo/mk_servo.f
ifeq ($(UNIT),servo_tb)
export VERILOG_TOP_PARAMS = GATE_LAG 0 STAMP_LAG 0 FRAMES 2
endif

# LDPC decoder at a reduced size for layout, because the full decoder is ten
# times what routes on these machines in one run. Z = 8 keeps the two-stage
# log shifter and the per-lane minimum search of Z = 256, and its arrays stay
# in flops. It has 30,004 cells (make synth-ldpc_small), against 81,439 at
# Z = 16 with the sizes of test-ldpc_small, and make test-ldpc_z8 runs it.
TOP_ldpc_small := mk_ldpc
FILES_ldpc_small := rtl/ldpc/mk_ldpc.f
ifeq ($(UNIT),ldpc_small)
export VERILOG_TOP_PARAMS = Z 8 NB_MAX 16 MB_MAX 4 NNZ_MAX 64 DEG_MAX 16
endif

# Layout sizes of the units that do not route whole on these machines, and
# the modules whose cell counts chose them. The slot store keeps two engines,
# one reader and the two recovery buffers at four slots (eight records).
# Modules take the parameters their parent gives them, except the FIR at four
# taps, which is the equalizer FIR's one size parameter.
TOP_recovery := mk_recovery
FILES_recovery := rtl/recovery/mk_recovery.f
TOP_slot4 := mk_slot_store
FILES_slot4 := rtl/slot/mk_slot_store.f
ifeq ($(UNIT),slot4)
export VERILOG_TOP_PARAMS = READERS 1 ENGINES 2 BUFFERS 6 REC_W 3
endif
TOP_eq_fir := mk_fir
FILES_eq_fir := rtl/eq/mk_eq.f
TOP_eq_fir4 := mk_fir
FILES_eq_fir4 := rtl/eq/mk_eq.f
ifeq ($(UNIT),eq_fir4)
export VERILOG_TOP_PARAMS = TAPS 4
endif
TOP_eq_lms := mk_eq_lms
FILES_eq_lms := rtl/eq/mk_eq.f
TOP_itr_est := mk_itr_est
FILES_itr_est := rtl/itr/mk_itr.f
TOP_itr_interp := mk_itr_interp
FILES_itr_interp := rtl/itr/mk_itr.f
TOP_itr_track := mk_itr_track
FILES_itr_track := rtl/itr/mk_itr.f
TOP_itr_nco := mk_itr_nco
FILES_itr_nco := rtl/itr/mk_itr.f
TOP_itr_elastic := mk_elastic
FILES_itr_elastic := rtl/itr/mk_itr.f
ifeq ($(UNIT),itr_elastic)
export VERILOG_TOP_PARAMS = WIDTH 20 DEPTH 16 LANES 8
endif
TOP_det_sub := mk_det_sub
FILES_det_sub := rtl/det/mk_det.f
TOP_det_fwd := mk_det_fwd
FILES_det_fwd := rtl/det/mk_det.f
TOP_det_llr := mk_det_llr
FILES_det_llr := rtl/det/mk_det.f
TOP_det_bwd := mk_det_bwd
FILES_det_bwd := rtl/det/mk_det.f
TOP_det_feed := mk_det_feed
FILES_det_feed := rtl/det/mk_det.f
TOP_det_sched := mk_det_sched
FILES_det_sched := rtl/det/mk_det.f
TOP_det_adapt := mk_det_adapt
FILES_det_adapt := rtl/det/mk_det_adapt.f
TOP_det_adapt_weight := mk_det_adapt_weight
FILES_det_adapt_weight := rtl/det/mk_det_adapt.f
TOP_det_adapt_grad := mk_det_adapt_grad
FILES_det_adapt_grad := rtl/det/mk_det_adapt.f
TOP_gates := mk_gates
FILES_gates := rtl/regs/mk_regs.f
TOP_read_area := mk_read_area
FILES_read_area := rtl/top/mk_read_path.f
TOP_engine_pass := mk_engine_pass
FILES_engine_pass := rtl/engine/mk_engine.f
TOP_engine_update := mk_engine_update
FILES_engine_update := rtl/engine/mk_engine.f

export DESIGN_NAME = $(TOP_$(UNIT))
export DESIGN_NICKNAME = $(UNIT)

# SR build at full size, with the engines, the detector and the slot store
# taken as cells of the boundary models that their own runs write, because
# one flat run needs more memory than the machines have
ifeq ($(UNIT),channel)
export VERILOG_TOP_PARAMS = READERS 1 ENGINES 2 SLOTS 8 RECOVERY_SLOTS 2 Z 256
export SYNTH_BLACKBOXES = mk_engine mk_det mk_slot_store
endif

# TDMR build, whose engines and slot store carry the second reader's samples
TOP_channel_tdmr := mk_channel
FILES_channel_tdmr := rtl/mk_channel_tdmr.f
TOP_slot_tdmr := mk_slot_store
FILES_slot_tdmr := rtl/slot/mk_slot_store.f
TOP_engine_tdmr := mk_engine
FILES_engine_tdmr := rtl/engine/mk_engine.f
ifeq ($(UNIT),channel_tdmr)
export VERILOG_TOP_PARAMS = READERS 2 ENGINES 2 SLOTS 8 RECOVERY_SLOTS 2 Z 256
export SYNTH_BLACKBOXES = mk_engine mk_det mk_slot_store
endif
ifeq ($(UNIT),slot_tdmr)
export VERILOG_TOP_PARAMS = READERS 2 ENGINES 2 BUFFERS 10 REC_W 4
endif
ifeq ($(UNIT),engine_tdmr)
export VERILOG_TOP_PARAMS = READERS 2
export SYNTH_BLACKBOXES = mk_ldpc mk_det
endif

# Largest corner of the size range (four engines, 16 slots), with the same
# parts as the SR build. The slot store and the engine are synthesized at the
# corner's sizes, because the record number is one bit wider with 32 records.
TOP_channel_e4s16 := mk_channel
FILES_channel_e4s16 := rtl/mk_channel_sr.f
TOP_slot_e4s16 := mk_slot_store
FILES_slot_e4s16 := rtl/slot/mk_slot_store.f
TOP_engine_s16 := mk_engine
FILES_engine_s16 := rtl/engine/mk_engine.f
ifeq ($(UNIT),channel_e4s16)
export VERILOG_TOP_PARAMS = READERS 1 ENGINES 4 SLOTS 16 RECOVERY_SLOTS 2 Z 256
export SYNTH_BLACKBOXES = mk_engine mk_det mk_slot_store
endif
ifeq ($(UNIT),slot_e4s16)
export VERILOG_TOP_PARAMS = READERS 1 ENGINES 4 BUFFERS 18 REC_W 5
endif
ifeq ($(UNIT),engine_s16)
export VERILOG_TOP_PARAMS = REC_W 5
export SYNTH_BLACKBOXES = mk_ldpc mk_det
endif

# Engine around its decoder and detector, and the detector around one branch
# metric lane and one sub-detector. The sub-detectors differ only in the
# constant offset of their step counters, and the first one stands for all
# eight.
ifeq ($(UNIT),engine)
export SYNTH_BLACKBOXES = mk_ldpc mk_det
endif
ifeq ($(UNIT),det)
export SYNTH_BLACKBOXES = mk_det_bm_lane mk_det_sub
endif
ifeq ($(UNIT),det_sub)
export VERILOG_TOP_PARAMS = SUB 0
endif

# Sources come through the file list, read from the repository root
export SYNTH_HDL_FRONTEND = slang
export VERILOG_FILES = $(sort $(wildcard $(REPO_DIR)/dv/macros/*.sv))
export SYNTH_SLANG_ARGS = -D MK_RAM_MACROS -f $(FILES_$(UNIT))
export SDC_FILE = $(REPO_DIR)/syn/constraint.sdc

export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 0

# Register arrays that Yosys infers as memories stay in flops up to 8,192 bits
# (the parameter capture FIFO, 4 x 1,502, and the detector adaptation's stage-6
# sums, 2 x 2,304). The RAM wrappers still map every array over 4,096 bits to
# macros.
export SYNTH_MEMORY_MAX_BITS = 8192

export ADDER_MAP_FILE :=

# Slow corner, with the fast corner kept for layout
export CORNER = WC
export CORNERS = WC BC

# Macros the RAM wrappers can map to
MACROS := fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64 \
	fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 fakeram7_256x32 fakeram_512x8
export ADDITIONAL_LEFS = $(foreach m,$(MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(m).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
