# Top-level round trip through global iterations, at the noisy round trip's SNR

RT_SNR_rt_global ?= 23

$(eval $(call rt_test,rt_global))
