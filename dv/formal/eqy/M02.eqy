# Mutant M02 against the original credit unit at its default ten buffers, run by make eqy-M02 from the repository root

[gold]
read_slang --top mk_sched_credit rtl/common/mk_pkg.sv rtl/sched/mk_sched_pkg.sv rtl/sched/mk_sched_credit.sv
prep -top mk_sched_credit
memory_map
opt_clean

[gate]
read_slang --top mk_sched_credit rtl/common/mk_pkg.sv rtl/sched/mk_sched_pkg.sv build/eqy_M02/mk_sched_credit.sv
prep -top mk_sched_credit
memory_map
opt_clean

[strategy sat]
use sat
depth 10
