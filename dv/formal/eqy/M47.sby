# Mutant M47 against the original engine, run by make miter-M47 from the repository root

[options]
mode prove
depth 2
timeout 3600

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS --top mk_engine_miter mk_pkg.sv mk_det_pkg.sv mk_ldpc_pkg.sv mk_sched_pkg.sv mk_slot_pkg.sv mk_engine_pkg.sv mk_engine_free.sv mk_engine.sv mk_engine_mutant.sv mk_engine_miter.sv
prep -top mk_engine_miter
memory_map
opt_clean

[files]
rtl/common/mk_pkg.sv
rtl/det/mk_det_pkg.sv
rtl/ldpc/mk_ldpc_pkg.sv
rtl/sched/mk_sched_pkg.sv
rtl/slot/mk_slot_pkg.sv
rtl/engine/mk_engine_pkg.sv
dv/formal/eqy/mk_engine_free.sv
rtl/engine/mk_engine.sv
build/miter_M47/mk_engine_mutant.sv
dv/formal/eqy/mk_engine_miter.sv
