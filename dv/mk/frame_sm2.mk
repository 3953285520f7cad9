# Framing: a false SM2 inside the window replaced by the true one
$(eval $(call vtest,frame_sm2,mk_frame_sm2_tb,dv/tb/frame/mk_frame_sm2_tb.f,,))
