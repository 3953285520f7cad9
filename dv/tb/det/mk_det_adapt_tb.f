-f rtl/det/mk_det.f
rtl/common/mk_zone_hold.sv
rtl/common/mk_wb_queue.sv
rtl/det/mk_det_adapt_pkg.sv
rtl/det/mk_det_adapt_grad.sv
rtl/det/mk_det_adapt_weight.sv
rtl/det/mk_det_adapt.sv
dv/tb/det/mk_det_adapt_tb.sv
