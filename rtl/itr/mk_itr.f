rtl/common/mk_pkg.sv
rtl/itr/mk_itr_pkg.sv
rtl/itr/mk_itr_coef_pkg.sv
rtl/common/mk_ram_1r1w.sv
rtl/common/mk_zone_hold.sv
rtl/itr/mk_itr_est.sv
rtl/itr/mk_itr_nco.sv
rtl/itr/mk_itr_interp.sv
rtl/itr/mk_itr_detect.sv
rtl/itr/mk_itr_track.sv
rtl/itr/mk_elastic.sv
rtl/itr/mk_itr.sv
