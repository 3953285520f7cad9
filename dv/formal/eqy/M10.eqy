# Mutant M10 against the original conditioning unit, run by make eqy-M10 from the repository root

[gold]
read_slang --top mk_cond rtl/common/mk_pkg.sv rtl/cond/mk_cond_pkg.sv rtl/cond/mk_cond_event.sv rtl/cond/mk_cond.sv
prep -top mk_cond
memory_map
opt_clean

[gate]
read_slang --top mk_cond rtl/common/mk_pkg.sv rtl/cond/mk_cond_pkg.sv rtl/cond/mk_cond_event.sv build/eqy_M10/mk_cond.sv
prep -top mk_cond
memory_map
opt_clean

# Each partition tries SAT first. The SAT strategy had not decided some wide partitions after 17 to
# 25 minutes (the 2,048-bit rotations of M16, the gain update of M10), so a partition that SAT leaves
# undecided within 60 s goes on to abc pdr, which proves it.
[strategy sat]
use sat
depth 10
timeout 60

[strategy pdr]
use sby
engine abc pdr
