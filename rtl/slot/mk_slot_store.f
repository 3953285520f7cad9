rtl/common/mk_pkg.sv
rtl/common/mk_ram_1p.sv
rtl/det/mk_det_pkg.sv
rtl/sched/mk_sched_pkg.sv
rtl/slot/mk_slot_pkg.sv
rtl/slot/mk_slot_store.sv
