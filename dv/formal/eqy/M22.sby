# Mutant M22 against the original slot store, run by make miter-M22 from the repository root

[options]
mode prove
depth 4
timeout 3600

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS --top mk_slot_store_read_miter mk_pkg.sv mk_det_pkg.sv mk_sched_pkg.sv mk_slot_pkg.sv mk_ram_1p_read.sv mk_slot_store.sv mk_slot_store_mutant.sv mk_slot_store_read_miter.sv
prep -top mk_slot_store_read_miter
opt_clean

[files]
rtl/common/mk_pkg.sv
rtl/det/mk_det_pkg.sv
rtl/sched/mk_sched_pkg.sv
rtl/slot/mk_slot_pkg.sv
dv/formal/eqy/mk_ram_1p_read.sv
rtl/slot/mk_slot_store.sv
build/miter_M22/mk_slot_store_mutant.sv
dv/formal/eqy/mk_slot_store_read_miter.sv
