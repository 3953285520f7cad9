rtl/common/mk_pkg.sv
rtl/det/mk_det_pkg.sv
rtl/common/mk_ram_1r1w.sv
rtl/det/mk_det_bm_lane.sv
rtl/det/mk_det_bmu.sv
rtl/det/mk_det_feed.sv
rtl/det/mk_det_fwd.sv
rtl/det/mk_det_bwd.sv
rtl/det/mk_det_llr.sv
rtl/det/mk_det_sub.sv
rtl/det/mk_det_sched.sv
rtl/det/mk_det.sv
