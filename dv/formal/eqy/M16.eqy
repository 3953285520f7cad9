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

[strategy sat]
use sat
depth 10
