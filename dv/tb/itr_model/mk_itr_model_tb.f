-f rtl/itr/mk_itr.f
dv/tb/itr_model/mk_itr_model_tb.sv
