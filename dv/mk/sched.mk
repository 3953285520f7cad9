# Sector scheduler: lint, proofs and testbench

SCHED_F := rtl/sched/mk_sched.f
SCHED_TB_F := dv/tb/sched/mk_sched_tb.f

UNIT_LINT += mk_sched:$(SCHED_F)
FORMAL += dv/formal/sched_e1.sby dv/formal/sched_e2.sby dv/formal/sched_e3.sby

$(eval $(call vtest,sched_directed,mk_sched_tb,$(SCHED_TB_F),,+mode=directed))
$(eval $(call vtest,sched_random,mk_sched_tb,$(SCHED_TB_F),,+mode=random +seed=1 +cycles=400000))
$(eval $(call vtest,sched_odd,mk_sched_tb,$(SCHED_TB_F),-GSLOTS=5 -GENGINES=3 -GRECOVERY_SLOTS=1,+mode=random +seed=7 +cycles=150000))

# Replay of a back-end model run: the model's sector table and pool trace are the expectation
SCHED_REPLAY_RUN := dv/tests/cases/sched/replay.run
$(BUILD)/sched_replay/model.txt: $(BUILD)/model/bin/backend_run $(SCHED_REPLAY_RUN)
	@mkdir -p $(dir $@)
	$(BUILD)/model/bin/backend_run $(SCHED_REPLAY_RUN) --trace > $@

$(eval $(call vtest,sched_replay,mk_sched_replay_tb,dv/tb/sched/mk_sched_replay_tb.f,,\
	+model=$(abspath $(BUILD)/sched_replay/model.txt) +line_delay=2000 +param_latency=8 +hold=3000 \
	+budget=9902 +sector_time=4951 +commit_time=600 +cost=7300 +limit=0 +cap=0))
build-sched_replay: $(BUILD)/sched_replay/model.txt

# The model's run with the read stream held off for nine sector times, which force-ends sectors
SCHED_HELD_RUN := dv/tests/cases/backend/held.run
$(BUILD)/sched_replay_held/model.txt: $(BUILD)/model/bin/backend_run $(SCHED_HELD_RUN)
	@mkdir -p $(dir $@)
	$(BUILD)/model/bin/backend_run $(SCHED_HELD_RUN) --trace > $@

$(eval $(call vtest,sched_replay_held,mk_sched_replay_tb,dv/tb/sched/mk_sched_replay_tb.f,,\
	+model=$(abspath $(BUILD)/sched_replay_held/model.txt) +line_delay=5200 +param_latency=8 \
	+hold=20000 +budget=9902 +sector_time=4951 +commit_time=600 +cost=7300 +limit=0 +cap=0 \
	+need_out_of_order=0))
build-sched_replay_held: $(BUILD)/sched_replay_held/model.txt
