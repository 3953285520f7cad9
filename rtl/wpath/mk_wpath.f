rtl/common/mk_pkg.sv
rtl/common/mk_ram_1r1w.sv
rtl/wpath/mk_wpath_pkg.sv
rtl/wpath/mk_wpath_rate.sv
rtl/wpath/mk_wpath_crc.sv
rtl/wpath/mk_wpath_scrambler.sv
rtl/wpath/mk_wpath_intake.sv
rtl/wpath/mk_wpath_encoder.sv
rtl/wpath/mk_wpath_media.sv
rtl/wpath/mk_wpath_precomp.sv
rtl/wpath/mk_wpath.sv
