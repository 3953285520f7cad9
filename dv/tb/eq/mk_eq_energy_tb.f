rtl/common/mk_pkg.sv
rtl/common/mk_zone_hold.sv
rtl/eq/mk_eq_pkg.sv
rtl/eq/mk_fir.sv
rtl/eq/mk_eq.sv
dv/tb/eq/mk_eq_energy_tb.sv
