-f rtl/engine/mk_engine.f
dv/tb/engine/mk_engine_gi_tb.sv
