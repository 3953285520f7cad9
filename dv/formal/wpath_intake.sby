[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL --top mk_wpath_intake_formal mk_pkg.sv mk_ram_1r1w.sv mk_wpath_pkg.sv mk_wpath_intake.sv mk_wpath_intake_formal.sv
prep -top mk_wpath_intake_formal

[files]
rtl/common/mk_pkg.sv
rtl/common/mk_ram_1r1w.sv
rtl/wpath/mk_wpath_pkg.sv
rtl/wpath/mk_wpath_intake.sv
dv/formal/mk_wpath_intake_formal.sv
