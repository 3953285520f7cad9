-f rtl/det/mk_det_adapt.f
dv/tb/det/mk_det_adapt_model_tb.sv
