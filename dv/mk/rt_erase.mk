# Top-level round trips with erasure events placed by the channel generator
$(eval $(call rt_test,rt_dropout))
$(eval $(call rt_test,rt_asperity))

# The second sector fails to decode whether or not the detectors run, because the asperity
# covers the first bits of its gate and so the acquisition window; README lists it
KNOWN_FAIL += rt_asperity

# Erased-bit counts against the read chain model, FIFO level, overflow and pop rules
$(eval $(call rt_test,rt_erase_stat))
