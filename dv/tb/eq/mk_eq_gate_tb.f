-f rtl/eq/mk_eq.f
dv/tb/eq/mk_eq_gate_tb.sv
