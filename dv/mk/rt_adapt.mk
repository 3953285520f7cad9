# Top-level adaptation tests: write-back, restore, software writes and a zone switch

$(eval $(call rt_test,rt_adapt_rules))
$(eval $(call rt_test,rt_adapt_switch))
