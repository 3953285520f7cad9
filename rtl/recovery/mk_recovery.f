rtl/common/mk_pkg.sv
rtl/recovery/mk_recovery_pkg.sv
rtl/recovery/mk_recovery.sv
