-f rtl/top/mk_read_path.f
rtl/regs/mk_regs_pkg.sv
rtl/regs/mk_gates.sv
rtl/regs/mk_code_loader.sv
rtl/regs/mk_regs_zone.sv
rtl/regs/mk_regs_erase.sv
rtl/regs/mk_regs.sv
rtl/wpath/mk_wpath_rate.sv
rtl/wpath/mk_wpath_intake.sv
rtl/wpath/mk_wpath_encoder.sv
rtl/wpath/mk_wpath_media.sv
rtl/wpath/mk_wpath_precomp.sv
rtl/wpath/mk_wpath.sv
rtl/top/mk_channel.sv
