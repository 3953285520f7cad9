-f rtl/eq/mk_eq.f
dv/tb/eq/mk_eq_energy_tb.sv
