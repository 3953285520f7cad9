rtl/common/mk_pkg.sv
rtl/regs/mk_regs_pkg.sv
rtl/wpath/mk_wpath_pkg.sv
rtl/common/mk_ram_1p.sv
rtl/common/mk_ram_1r1w.sv
rtl/common/mk_fifo.sv
rtl/common/mk_zone_hold.sv
rtl/regs/mk_gates.sv
rtl/regs/mk_code_loader.sv
rtl/regs/mk_regs.sv
rtl/wpath/mk_wpath_rate.sv
rtl/wpath/mk_wpath_crc.sv
rtl/wpath/mk_wpath_scrambler.sv
rtl/wpath/mk_wpath_intake.sv
rtl/wpath/mk_wpath_encoder.sv
rtl/wpath/mk_wpath_media.sv
rtl/wpath/mk_wpath_precomp.sv
rtl/wpath/mk_wpath.sv
rtl/top/mk_channel.sv
