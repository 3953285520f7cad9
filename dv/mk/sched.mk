# Sector scheduler: lint, proofs and testbench

SCHED_F := rtl/sched/mk_sched.f
SCHED_TB_F := dv/tb/sched/mk_sched_tb.f

UNIT_LINT += mk_sched:$(SCHED_F)
FORMAL += dv/formal/sched_e1.sby dv/formal/sched_e2.sby

$(eval $(call vtest,sched_directed,mk_sched_tb,$(SCHED_TB_F),,+mode=directed))
$(eval $(call vtest,sched_random,mk_sched_tb,$(SCHED_TB_F),,+mode=random +seed=1 +cycles=400000))
$(eval $(call vtest,sched_odd,mk_sched_tb,$(SCHED_TB_F),-GSLOTS=5 -GENGINES=3 -GRECOVERY_SLOTS=1,+mode=random +seed=7 +cycles=150000))
