-f rtl/mk_channel_sr.f
dv/tb/top/mk_tb_pkg.sv
dv/tb/top/mk_tb_harness.sv
