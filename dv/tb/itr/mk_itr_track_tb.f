rtl/common/mk_pkg.sv
rtl/itr/mk_itr_pkg.sv
rtl/itr/mk_itr_detect.sv
rtl/itr/mk_itr_track.sv
dv/tb/itr/mk_itr_track_tb.sv
