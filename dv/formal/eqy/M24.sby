# Mutant M24 against the original commit unit, run by make miter-M24 from the repository root

[options]
mode prove
depth 2
timeout 3600

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS --top mk_commit_miter mk_pkg.sv mk_fifo.sv mk_wpath_pkg.sv mk_commit_free.sv mk_commit_pkg.sv mk_commit.sv mk_commit_mutant.sv mk_commit_miter.sv
prep -top mk_commit_miter
memory_map
opt_clean

[files]
rtl/common/mk_pkg.sv
rtl/common/mk_fifo.sv
rtl/wpath/mk_wpath_pkg.sv
dv/formal/eqy/mk_commit_free.sv
rtl/commit/mk_commit_pkg.sv
rtl/commit/mk_commit.sv
build/miter_M24/mk_commit_mutant.sv
dv/formal/eqy/mk_commit_miter.sv
