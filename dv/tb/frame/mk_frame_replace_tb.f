rtl/common/mk_pkg.sv
rtl/frame/mk_frame_pkg.sv
rtl/frame/mk_frame.sv
dv/tb/frame/mk_frame_replace_tb.sv
