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

[strategy sat]
use sat
depth 10
