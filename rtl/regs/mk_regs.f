rtl/common/mk_pkg.sv
rtl/regs/mk_regs_pkg.sv
rtl/common/mk_ram_1r1w.sv
rtl/common/mk_fifo.sv
rtl/regs/mk_code_loader.sv
rtl/regs/mk_gates.sv
rtl/regs/mk_regs_zone.sv
rtl/regs/mk_regs_erase.sv
rtl/regs/mk_regs.sv
