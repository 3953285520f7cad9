rtl/common/mk_pkg.sv
rtl/ldpc/mk_ldpc_pkg.sv
rtl/common/mk_ram_1r1w.sv
rtl/ldpc/mk_ldpc_rotate.sv
rtl/ldpc/mk_ldpc_read.sv
rtl/ldpc/mk_ldpc_write.sv
rtl/ldpc/mk_ldpc_hazard.sv
rtl/ldpc/mk_ldpc_cnu.sv
rtl/ldpc/mk_ldpc_ctrl.sv
rtl/ldpc/mk_ldpc.sv
