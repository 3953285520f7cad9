# Mutant M16 against the original rotator at its default Z = 256, run by make eqy-M16 from the repository root

[gold]
read_slang --top mk_ldpc_rotate rtl/ldpc/mk_ldpc_rotate.sv
prep -top mk_ldpc_rotate
memory_map
opt_clean

[gate]
read_slang --top mk_ldpc_rotate build/eqy_M16/mk_ldpc_rotate.sv
prep -top mk_ldpc_rotate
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
