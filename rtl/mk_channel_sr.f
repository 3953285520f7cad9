rtl/common/mk_pkg.sv
rtl/common/mk_ram_1p.sv
rtl/common/mk_ram_1r1w.sv
rtl/top/mk_channel.sv
