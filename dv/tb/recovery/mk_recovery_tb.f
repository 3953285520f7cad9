rtl/common/mk_pkg.sv
rtl/recovery/mk_recovery_pkg.sv
rtl/recovery/mk_recovery.sv
dv/tb/recovery/mk_recovery_model_pkg.sv
dv/tb/recovery/mk_recovery_tb.sv
