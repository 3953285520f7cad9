[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL --top mk_det_sched_formal mk_pkg.sv mk_det_pkg.sv mk_det_sched.sv mk_det_sched_formal.sv
prep -top mk_det_sched_formal

[files]
rtl/common/mk_pkg.sv
rtl/det/mk_det_pkg.sv
rtl/det/mk_det_sched.sv
dv/formal/mk_det_sched_formal.sv
