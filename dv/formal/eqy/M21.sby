# Mutant M21 against the original slot store, run by make miter-M21 from the repository root

[options]
mode prove
depth 2
timeout 3600

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS --top mk_slot_store_miter mk_pkg.sv mk_det_pkg.sv mk_sched_pkg.sv mk_slot_pkg.sv mk_ram_1p_free.sv mk_slot_store.sv mk_slot_store_mutant.sv mk_slot_store_miter.sv
prep -top mk_slot_store_miter
opt_clean

[files]
rtl/common/mk_pkg.sv
rtl/det/mk_det_pkg.sv
rtl/sched/mk_sched_pkg.sv
rtl/slot/mk_slot_pkg.sv
dv/formal/eqy/mk_ram_1p_free.sv
rtl/slot/mk_slot_store.sv
build/miter_M21/mk_slot_store_mutant.sv
dv/formal/eqy/mk_slot_store_miter.sv
