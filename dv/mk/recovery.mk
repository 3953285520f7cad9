# Recovery unit: lint and testbench

RECOVERY_F := rtl/recovery/mk_recovery.f
RECOVERY_TB_F := dv/tb/recovery/mk_recovery_tb.f

UNIT_LINT += mk_recovery:$(RECOVERY_F)

$(eval $(call vtest,recovery,mk_recovery_tb,$(RECOVERY_TB_F),,+seed=3 +cycles=200000))
