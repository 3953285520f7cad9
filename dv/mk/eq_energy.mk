# Equalizer energy windows: stop marker, next start marker, shared beat and the beat limit
$(eval $(call vtest,eq_energy,mk_eq_energy_tb,dv/tb/eq/mk_eq_energy_tb.f,,))
