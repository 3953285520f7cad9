-f rtl/itr/mk_itr.f
dv/tb/itr/mk_itr_tb.sv
