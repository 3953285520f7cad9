[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --no-synthesis-define -DFORMAL --top mk_sched_live_formal -G SLOTS=4 -G ENGINES=2 -G RECOVERY_SLOTS=2 mk_pkg.sv mk_sched_pkg.sv mk_sched_pick.sv mk_sched_records.sv mk_sched_owner.sv mk_sched_engines.sv mk_sched_credit.sv mk_sched_out.sv mk_sched_check.sv mk_sched.sv mk_sched_live_formal.sv
prep -top mk_sched_live_formal
# The scheduler's own assertions are proved by sched_e3.sby at these sizes
# with every input free, so they are hypotheses here
chformal -assert2assume c:u_sched.*

[files]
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
