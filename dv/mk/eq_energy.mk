# Equalizer energy windows: stop marker, next start marker, stop on the start beat and the beat limit
$(eval $(call vtest,eq_energy,mk_eq_energy_tb,dv/tb/eq/mk_eq_energy_tb.f,,))
