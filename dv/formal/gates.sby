[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL --top mk_gates_formal mk_pkg.sv mk_regs_pkg.sv mk_gates.sv mk_gates_formal.sv
prep -top mk_gates_formal

[files]
rtl/common/mk_pkg.sv
rtl/regs/mk_regs_pkg.sv
rtl/regs/mk_gates.sv
dv/formal/mk_gates_formal.sv
