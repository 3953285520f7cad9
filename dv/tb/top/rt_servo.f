-f dv/tb/top/mk_tb_top.f
dv/tb/top/rt_env.sv
dv/tb/top/rt_servo_tb.sv
