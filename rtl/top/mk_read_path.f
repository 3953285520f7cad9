rtl/common/mk_pkg.sv
rtl/common/mk_ram_1p.sv
rtl/common/mk_ram_1r1w.sv
rtl/common/mk_fifo.sv
rtl/common/mk_wb_queue.sv
rtl/common/mk_zone_hold.sv
rtl/cond/mk_cond_pkg.sv
rtl/cond/mk_cond_event.sv
rtl/cond/mk_cond.sv
rtl/itr/mk_itr_pkg.sv
rtl/itr/mk_itr_coef_pkg.sv
rtl/itr/mk_itr_est.sv
rtl/itr/mk_itr_nco.sv
rtl/itr/mk_itr_interp.sv
rtl/itr/mk_itr_detect.sv
rtl/itr/mk_itr_track.sv
rtl/itr/mk_elastic.sv
rtl/itr/mk_itr.sv
rtl/eq/mk_eq_pkg.sv
rtl/eq/mk_fir.sv
rtl/eq/mk_eq_lms.sv
rtl/eq/mk_eq.sv
rtl/frame/mk_frame_pkg.sv
rtl/frame/mk_frame.sv
rtl/det/mk_det_pkg.sv
rtl/det/mk_det_bm_lane.sv
rtl/det/mk_det_bmu.sv
rtl/det/mk_det_feed.sv
rtl/det/mk_det_fwd.sv
rtl/det/mk_det_bwd.sv
rtl/det/mk_det_llr.sv
rtl/det/mk_det_sub.sv
rtl/det/mk_det_sched.sv
rtl/det/mk_det.sv
rtl/det/mk_det_adapt_pkg.sv
rtl/det/mk_det_adapt_grad.sv
rtl/det/mk_det_adapt_weight.sv
rtl/det/mk_det_adapt.sv
rtl/sched/mk_sched_pkg.sv
rtl/sched/mk_sched_pick.sv
rtl/sched/mk_sched_records.sv
rtl/sched/mk_sched_owner.sv
rtl/sched/mk_sched_engines.sv
rtl/sched/mk_sched_credit.sv
rtl/sched/mk_sched_out.sv
rtl/sched/mk_sched_check.sv
rtl/sched/mk_sched.sv
rtl/slot/mk_slot_pkg.sv
rtl/slot/mk_slot_store.sv
rtl/ldpc/mk_ldpc_pkg.sv
rtl/ldpc/mk_ldpc_rotate.sv
rtl/ldpc/mk_ldpc_read.sv
rtl/ldpc/mk_ldpc_write.sv
rtl/ldpc/mk_ldpc_hazard.sv
rtl/ldpc/mk_ldpc_cnu.sv
rtl/ldpc/mk_ldpc_ctrl.sv
rtl/ldpc/mk_ldpc.sv
rtl/engine/mk_engine_pkg.sv
rtl/engine/mk_engine_pass.sv
rtl/engine/mk_engine_update.sv
rtl/engine/mk_engine.sv
rtl/wpath/mk_wpath_pkg.sv
rtl/wpath/mk_wpath_crc.sv
rtl/wpath/mk_wpath_scrambler.sv
rtl/commit/mk_commit_pkg.sv
rtl/commit/mk_commit.sv
rtl/servo/mk_servo_pkg.sv
rtl/servo/mk_servo_rec_pkg.sv
rtl/servo/mk_servo_phase.sv
rtl/servo/mk_servo_viterbi.sv
rtl/servo/mk_servo_dft.sv
rtl/servo/mk_servo_pes.sv
rtl/servo/mk_servo_out.sv
rtl/servo/mk_servo.sv
rtl/recovery/mk_recovery_pkg.sv
rtl/recovery/mk_recovery.sv
rtl/top/mk_read_line.sv
rtl/top/mk_read_area.sv
rtl/top/mk_read_back.sv
rtl/top/mk_read_path.sv
