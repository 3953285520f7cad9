# Conditioning: erasure detectors against the placement of injected events
UNIT_LINT += mk_cond:rtl/cond/mk_cond.f
$(eval $(call vtest,cond_erase,mk_cond_erase_tb,dv/tb/cond/mk_cond_erase_tb.f,,))
