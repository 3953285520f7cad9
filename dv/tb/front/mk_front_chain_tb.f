-f rtl/eq/mk_eq.f
-f rtl/frame/mk_frame.f
dv/tb/front/mk_front_chain_tb.sv
