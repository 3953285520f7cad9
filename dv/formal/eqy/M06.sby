# Mutant M06 against the original write intake, run by make miter-M06 from the repository root

[options]
mode prove
depth 2
timeout 3600

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS --top mk_wpath_intake_miter mk_pkg.sv mk_ram_1r1w.sv mk_wpath_pkg.sv mk_wpath_intake.sv mk_wpath_intake_mutant.sv mk_wpath_intake_miter.sv
prep -top mk_wpath_intake_miter
memory_map
opt_clean

[files]
rtl/common/mk_pkg.sv
rtl/common/mk_ram_1r1w.sv
rtl/wpath/mk_wpath_pkg.sv
rtl/wpath/mk_wpath_intake.sv
build/miter_M06/mk_wpath_intake_mutant.sv
dv/formal/eqy/mk_wpath_intake_miter.sv
