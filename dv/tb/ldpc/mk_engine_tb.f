-f rtl/engine/mk_engine.f
dv/tb/ldpc/mk_engine_tb.sv
