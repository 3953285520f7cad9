# Sector scheduler: lint, proofs and testbench

SCHED_F := rtl/sched/mk_sched.f
SCHED_TB_F := dv/tb/sched/mk_sched_tb.f

UNIT_LINT += mk_sched:$(SCHED_F)
FORMAL += dv/formal/sched_e1.sby dv/formal/sched_e2.sby dv/formal/sched_e3.sby

$(eval $(call vtest,sched_directed,mk_sched_tb,$(SCHED_TB_F),,+mode=directed))
$(eval $(call vtest,sched_random,mk_sched_tb,$(SCHED_TB_F),,+mode=random +seed=1 +cycles=400000))
$(eval $(call vtest,sched_odd,mk_sched_tb,$(SCHED_TB_F),-GSLOTS=5 -GENGINES=3 -GRECOVERY_SLOTS=1,+mode=random +seed=7 +cycles=150000))

# Replays of back-end model runs: the model's sector table, zone fields and event trace are the
# expectation, and +need lists, separated by colons, the event kinds that the run must show
define sched_replay
$$(BUILD)/$(1)/model.txt: $$(BUILD)/model/bin/backend_run $(2)
	@mkdir -p $$(dir $$@)
	$$(BUILD)/model/bin/backend_run $(2) --trace > $$@

$$(eval $$(call vtest,$(1),mk_sched_replay_tb,dv/tb/sched/mk_sched_replay_tb.f,,\
	+model=$$(abspath $$(BUILD)/$(1)/model.txt) +param_latency=8 $(3)))
build-$(1): $$(BUILD)/$(1)/model.txt
endef

# Gates 1,500 cycles apart on two engines, with completions ahead of older sectors
$(eval $(call sched_replay,sched_replay,dv/tests/cases/sched/replay.run,+need=release))

# The read stream held off for nine sector times, which force-ends sectors
$(eval $(call sched_replay,sched_replay_held,dv/tests/cases/backend/held.run,+need_out_of_order=0))

# Deadlines that abort an engine in its load, LDPC, detector and write-back phases
$(eval $(call sched_replay,sched_replay_abort,dv/tests/cases/sched/abort.run,+need_out_of_order=0 \
	+need=abort_deadline_load:abort_deadline_ldpc:abort_deadline_detector:abort_deadline_writeback:grant))

# Global iterations granted and refused by the pool, the deadline and the limit alone
$(eval $(call sched_replay,sched_replay_global,dv/tests/cases/sched/global.run,+need_out_of_order=0 \
	+need=grant:refuse_pool:refuse_deadline:refuse_limit))

# Recovery jobs during back-to-back reads: dispatched on idle engines, aborted for ready sectors
# and dispatched again, granted global iterations, finished and released
$(eval $(call sched_replay,sched_replay_rjob,dv/tests/cases/sched/rjob.run,+need_out_of_order=0 \
	+need=job_request:job_dispatch:abort_job_load:job_redispatch:grant_job:job_done:release))

# Commit in time at the proof's sizes and at the default ring, against random traffic that keeps to
# the proof's environment (dv/formal/sched_live.sby)
$(eval $(call vtest,sched_live,mk_sched_live_tb,dv/tb/sched/mk_sched_live_tb.f,,+cycles=200000))
$(eval $(call vtest,sched_live_wide,mk_sched_live_tb,dv/tb/sched/mk_sched_live_tb.f,-GSLOTS=8 -GSECTOR_TIME=40 \
	-GCOMMIT_TIME=12 -GSPACING=12 -GSYNC_WINDOW=8 -GLINE_TIME=30 -GPARAM_TIME=5 -GCOMMIT_LATENCY=10 -GAGE_W=9,+cycles=400000 +done=3 +gate=20 +need_ready=0))

# Every record commits by its deadline plus the commit time, at small sizes
FORMAL += dv/formal/sched_live.sby

# Covers of that proof's environment, outside CI for their run time
.PHONY: proof-sched_live_cover
proof-sched_live_cover:
	@mkdir -p $(BUILD)/formal
	@$(SBY) -f -d $(BUILD)/formal/sched_live_cover dv/formal/sched_live_cover.sby \
	  > $(BUILD)/formal/sched_live_cover.log 2>&1 || true
	@$(PYTHON) dv/formal/report.py sched_live_cover dv/formal/sched_live_cover.sby \
	  $(BUILD)/formal/sched_live_cover.log || { tail -20 $(BUILD)/formal/sched_live_cover.log; exit 1; }
