rtl/common/mk_pkg.sv
rtl/sched/mk_sched_pkg.sv
rtl/sched/mk_sched_pick.sv
rtl/sched/mk_sched_records.sv
rtl/sched/mk_sched_owner.sv
rtl/sched/mk_sched_engines.sv
rtl/sched/mk_sched_credit.sv
rtl/sched/mk_sched_out.sv
rtl/sched/mk_sched_check.sv
rtl/sched/mk_sched.sv
dv/formal/mk_sched_live_formal.sv
dv/tb/sched/mk_sched_live_tb.sv
