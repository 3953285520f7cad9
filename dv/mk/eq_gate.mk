# Equalizer gates whose start beat carries their stop, alone and after an open gate
$(eval $(call vtest,eq_one_beat_gate,mk_eq_gate_tb,dv/tb/eq/mk_eq_gate_tb.f,,))
