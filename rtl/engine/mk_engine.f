rtl/common/mk_pkg.sv
rtl/det/mk_det_pkg.sv
rtl/ldpc/mk_ldpc_pkg.sv
rtl/sched/mk_sched_pkg.sv
rtl/slot/mk_slot_pkg.sv
rtl/engine/mk_engine_pkg.sv
rtl/common/mk_ram_1r1w.sv
rtl/eq/mk_fir.sv
rtl/det/mk_det_bm_lane.sv
rtl/det/mk_det_bmu.sv
rtl/det/mk_det_feed.sv
rtl/det/mk_det_fwd.sv
rtl/det/mk_det_bwd.sv
rtl/det/mk_det_llr.sv
rtl/det/mk_det_sub.sv
rtl/det/mk_det_sched.sv
rtl/det/mk_det.sv
rtl/ldpc/mk_ldpc_rotate.sv
rtl/ldpc/mk_ldpc_read.sv
rtl/ldpc/mk_ldpc_write.sv
rtl/ldpc/mk_ldpc_hazard.sv
rtl/ldpc/mk_ldpc_cnu.sv
rtl/ldpc/mk_ldpc_ctrl.sv
rtl/ldpc/mk_ldpc.sv
rtl/engine/mk_engine_pass.sv
rtl/engine/mk_engine_update.sv
rtl/engine/mk_engine.sv
