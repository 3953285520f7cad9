-f dv/tb/top/mk_tb_top.f
dv/tb/top/write_tb_pkg.sv
dv/tb/top/write_env.sv
dv/tb/top/write_random_tb.sv
