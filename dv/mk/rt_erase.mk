# Top-level round trips with erasure events placed by the channel generator
$(eval $(call rt_test,rt_dropout))
$(eval $(call rt_test,rt_asperity))
