# Commit: lint and the timing test
UNIT_LINT += mk_commit:rtl/commit/mk_commit.f

$(eval $(call vtest,commit_timing,mk_commit_timing_tb,dv/tb/commit/mk_commit_timing_tb.f,,))
