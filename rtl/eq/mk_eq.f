rtl/common/mk_pkg.sv
rtl/common/mk_zone_hold.sv
rtl/common/mk_fifo.sv
rtl/common/mk_wb_queue.sv
rtl/eq/mk_eq_pkg.sv
rtl/eq/mk_fir.sv
rtl/eq/mk_eq_lms.sv
rtl/eq/mk_eq.sv
