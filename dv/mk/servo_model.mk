# Servo demodulator against the reference model, every stream word compared

SERVO_MODEL_TB_F := dv/tb/servo/mk_servo_model_tb.f
SERVO_MODEL_TOOL := $(BUILD)/model/bin/servo_vectors

# Generator options, then the ready mode of the tool and the bench
SM_GEN_servo_model_tracks := --frames 8 --seed 11 --tracks 0,65535,1,32768,21845,43690,4660,51966 \
	--sectors 0,255,1,128,85,170,18,254
SM_READY_servo_model_tracks := always

SM_GEN_servo_model_offsets := --frames 8 --seed 12 --offsets=-0.45,-0.3,-0.15,-0.05,0.05,0.15,0.3,0.45
SM_READY_servo_model_offsets := random

SM_GEN_servo_model_viterbi := --frames 6 --seed 13 --inject 0:0,1:7,2:15,3:16,4:23,5:3 --snr 30
SM_READY_servo_model_viterbi := always

SM_GEN_servo_model_missed := --frames 6 --seed 14 --nomark 1,4 --short 2
SM_READY_servo_model_missed := random

# Stream held while five frames arrive, so the FIFO drops three
SM_GEN_servo_model_full := --frames 8 --seed 15 --space 20
SM_READY_servo_model_full := hold=3900

SM_GEN_servo_model_drift := --frames 6 --seed 16 --drift 0.0015 --snr 22
SM_READY_servo_model_drift := random

SM_GEN_servo_model_mark := --frames 6 --seed 19 --mark-errors 0:1,1:2,2:3,4:2,5:5 --acq-delay 16
SM_READY_servo_model_mark := always

# Low SNR with asymmetry, where slicer and Viterbi decisions and phase picks are close
SM_GEN_servo_model_noisy := --frames 10 --seed 21 --snr 14 --asym 0.15 --jitter 0.4 --drift -0.001
SM_READY_servo_model_noisy := always

# Weak signal, so marks are missed and a track number is decoded wrong
SM_GEN_servo_model_weak := --frames 10 --seed 22 --snr 6 --asym 0.2 --jitter 0.6
SM_READY_servo_model_weak := random

# Gates ending at the mark (G_END = m and m + 1) and at the frame end (G_END = L and L + 1)
SM_GEN_servo_model_edge := --frames 4 --seed 23
SM_READY_servo_model_edge := always
SM_STOPS_servo_model_edge := 96 97 678 679

# Twenty random wedges at a middling SNR with drift, asymmetry and a moved acquisition window
SM_GEN_servo_model_random := --frames 20 --seed 31 --snr 18 --drift 0.0008 --asym 0.08 --acq-delay 5
SM_READY_servo_model_random := random

SERVO_MODEL_TESTS := servo_model_tracks servo_model_offsets servo_model_viterbi servo_model_missed \
	servo_model_full servo_model_drift servo_model_mark servo_model_noisy servo_model_weak \
	servo_model_edge servo_model_random

# Move gate ends to the given word counts after each gate's start
sm_stops = $(if $(SM_STOPS_$(1)),awk -v stops="$(SM_STOPS_$(1))" \
	'BEGIN { split(stops, s, " ") } /^\#/ { print; next } { $$$$3 = $$$$2 + s[$$$$1 + 1]; print }' \
	$(BUILD)/$(1)/wedge.truth > $(BUILD)/$(1)/wedge.truth.new && \
	mv $(BUILD)/$(1)/wedge.truth.new $(BUILD)/$(1)/wedge.truth)

# Bench plusargs from the ready mode
sm_run = +ready=$(firstword $(subst =, ,$(1))) $(if $(findstring hold=,$(1)),+hold=$(lastword $(subst =, ,$(1))))

define servo_model_case
$(BUILD)/$(1)/wedge.expect: $(SERVO_GEN) $(SERVO_MODEL_TOOL)
	@mkdir -p $$(dir $$@)
	$(PYTHON) $(SERVO_GEN) $(SM_GEN_$(1)) --out $(BUILD)/$(1)/wedge
	$(call sm_stops,$(1))
	$(SERVO_MODEL_TOOL) $(BUILD)/$(1)/wedge $(SM_READY_$(1))
$$(eval $$(call vtest,$(1),mk_servo_model_tb,$(SERVO_MODEL_TB_F),,+case=wedge $(call sm_run,$(SM_READY_$(1)))))
build-$(1): $(BUILD)/$(1)/wedge.expect
endef

$(foreach t,$(SERVO_MODEL_TESTS),$(eval $(call servo_model_case,$(t))))

# The top-level servo test compares its frame with the model through the conditioning
build-rt_servo: $(BUILD)/model/bin/servo_chain_vectors
