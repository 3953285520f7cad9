+incdir+dv/tb/top
-f rtl/mk_channel_sr.f
dv/tb/top/mk_tb_pkg.sv
dv/tb/top/write_tb_pkg.sv
dv/tb/top/mk_tb_harness.sv
dv/tb/top/rt_env.sv
dv/tb/top/write_env.sv
dv/tb/top/rt_model_env.sv
dv/tb/top/rec_env.sv
dv/tb/top/rt_tdmr_env.sv
dv/tb/top/mk_tb_cover.sv
dv/tb/top/mk_tb_top.sv
