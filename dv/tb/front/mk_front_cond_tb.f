-f rtl/cond/mk_cond.f
dv/tb/front/mk_front_cond_tb.sv
