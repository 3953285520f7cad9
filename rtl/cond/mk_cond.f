rtl/common/mk_pkg.sv
rtl/cond/mk_cond_pkg.sv
rtl/cond/mk_cond_event.sv
rtl/cond/mk_cond.sv
