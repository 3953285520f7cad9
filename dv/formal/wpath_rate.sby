[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top mk_wpath_rate_formal mk_pkg.sv mk_wpath_pkg.sv mk_wpath_rate.sv mk_wpath_rate_formal.sv
prep -top mk_wpath_rate_formal

[files]
rtl/common/mk_pkg.sv
rtl/wpath/mk_wpath_pkg.sv
rtl/wpath/mk_wpath_rate.sv
dv/formal/mk_wpath_rate_formal.sv
