[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL --top mk_ldpc_hazard_formal mk_pkg.sv mk_ldpc_pkg.sv mk_ram_1r1w.sv mk_ldpc_rotate.sv mk_ldpc_read.sv mk_ldpc_write.sv mk_ldpc_hazard.sv mk_ldpc_cnu.sv mk_ldpc_ctrl.sv mk_ldpc.sv mk_ldpc_hazard_formal.sv
prep -top mk_ldpc_hazard_formal
cutpoint w:u_dut.new_msg
opt_clean
flatten
# The stop syndrome and the shortened-bit sign need datapath invariants that
# the design does not carry, so ldpc_stop.sby checks them to a bounded depth
chformal -remove c:*a_stop_syndrome c:*a_shortened_positive

[files]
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
dv/formal/mk_ldpc_hazard_formal.sv
