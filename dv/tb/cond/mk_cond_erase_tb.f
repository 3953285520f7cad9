-f rtl/cond/mk_cond.f
dv/tb/cond/mk_cond_erase_tb.sv
