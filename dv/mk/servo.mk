# Servo demodulator: generated wedges through the unit testbench

SERVO_F := rtl/servo/mk_servo.f
SERVO_TB_F := dv/tb/servo/mk_servo_tb.f
SERVO_GEN := dv/gen/servo.py

UNIT_LINT += mk_servo:$(SERVO_F)

# Regenerate the reciprocal table
.PHONY: servo-rec
servo-rec:
	$(PYTHON) rtl/servo/mk_servo_rec.py

# Track and sector numbers at the extremes and in between
SERVO_GEN_servo_tracks := --frames 8 --seed 11 --tracks 0,65535,1,32768,21845,43690,4660,51966 \
	--sectors 0,255,1,128,85,170,18,254
SERVO_RUN_servo_tracks := +ready=always

# Reader offsets across the track, random backpressure
SERVO_GEN_servo_offsets := --frames 8 --seed 12 --offsets=-0.45,-0.3,-0.15,-0.05,0.05,0.15,0.3,0.45
SERVO_RUN_servo_offsets := +ready=random

# A spike on one middle boundary per gate that a slicer gets wrong
SERVO_GEN_servo_viterbi := --frames 6 --seed 13 --inject 0:0,1:7,2:15,3:16,4:23,5:3 --snr 30
SERVO_RUN_servo_viterbi := +ready=always

# Gates without a mark and a gate that falls inside the bursts
SERVO_GEN_servo_missed := --frames 6 --seed 14 --nomark 1,4 --short 2
SERVO_RUN_servo_missed := +ready=random

# Stream held while five frames arrive, then released
SERVO_GEN_servo_full := --frames 8 --seed 15 --space 20
SERVO_RUN_servo_full := +ready=hold +hold=3900

# Cell rate 0.15% fast and lower SNR
SERVO_GEN_servo_drift := --frames 6 --seed 16 --drift 0.0015 --snr 22
SERVO_RUN_servo_drift := +ready=random

# Reset inside the bursts of gate 2, then a gate in the first cycle after a reset
SERVO_GEN_servo_reset := --frames 6 --seed 17
SERVO_RUN_servo_reset := +ready=random +reset_at=1800
SERVO_GEN_servo_reset_edge := --frames 6 --seed 18 --space 60
SERVO_RUN_servo_reset_edge := +ready=always +reset_at=2255

# Marks with flipped transitions up to and past SAM_TOL, acquisition window moved by ACQ_DELAY
SERVO_GEN_servo_mark := --frames 6 --seed 19 --mark-errors 0:1,1:2,2:3,4:2,5:5 --acq-delay 16
SERVO_RUN_servo_mark := +ready=random

SERVO_TESTS := servo_tracks servo_offsets servo_viterbi servo_missed servo_full servo_drift \
	servo_reset servo_reset_edge servo_mark

define servo_case
$(BUILD)/$(1)/wedge.samples: $(SERVO_GEN)
	@mkdir -p $$(dir $$@)
	$(PYTHON) $(SERVO_GEN) $(SERVO_GEN_$(1)) --out $(BUILD)/$(1)/wedge
$$(eval $$(call vtest,$(1),mk_servo_tb,$(SERVO_TB_F),,+case=wedge $(SERVO_RUN_$(1))))
build-$(1): $(BUILD)/$(1)/wedge.samples
endef

$(foreach t,$(SERVO_TESTS),$(eval $(call servo_case,$(t))))

# Servo gate between back-to-back read gates at the top level
$(eval $(call rt_test,rt_servo))
