-f dv/tb/top/mk_tb_top.f
dv/tb/top/tb_top_gates.sv
