rtl/common/mk_pkg.sv
rtl/wpath/mk_wpath_pkg.sv
rtl/wpath/mk_wpath_crc.sv
rtl/wpath/mk_wpath_scrambler.sv
rtl/common/mk_fifo.sv
rtl/commit/mk_commit_pkg.sv
rtl/commit/mk_commit.sv
dv/tb/commit/mk_commit_timing_tb.sv
