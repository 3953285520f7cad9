# Mutant M32 against the original branch-metric lane, run by make eqy-M32 from the repository root

[gold]
read_slang --top mk_det_bm_lane rtl/common/mk_pkg.sv rtl/det/mk_det_pkg.sv rtl/det/mk_det_bm_lane.sv
prep -top mk_det_bm_lane
memory_map
opt_clean

[gate]
read_slang --top mk_det_bm_lane rtl/common/mk_pkg.sv rtl/det/mk_det_pkg.sv build/eqy_M32/mk_det_bm_lane.sv
prep -top mk_det_bm_lane
memory_map
opt_clean

[strategy sat]
use sat
depth 10
