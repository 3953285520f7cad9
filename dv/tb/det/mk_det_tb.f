-f rtl/det/mk_det.f
dv/tb/det/mk_det_tb.sv
