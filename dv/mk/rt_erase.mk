# Top-level round trips with erasure events placed by the channel generator
$(eval $(call rt_test,rt_dropout))
$(eval $(call rt_test,rt_asperity))

# Erased-bit counts against the read chain model, FIFO level, overflow and pop rules
$(eval $(call rt_test,rt_erase_stat))
