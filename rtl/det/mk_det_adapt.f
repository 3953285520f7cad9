rtl/common/mk_pkg.sv
rtl/common/mk_ram_1r1w.sv
rtl/common/mk_wb_queue.sv
rtl/det/mk_det_pkg.sv
rtl/det/mk_det_adapt_pkg.sv
rtl/det/mk_det_adapt_grad.sv
rtl/det/mk_det_adapt_weight.sv
rtl/det/mk_det_adapt.sv
