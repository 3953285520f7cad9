`verilator_config
// Each waiver names the file and the reason.

// Package constants serve every unit, and each build uses a subset of them
lint_off -rule UNUSEDPARAM -file "*rtl/common/mk_pkg.sv"

// Inputs of units that are not built yet
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/mk_channel.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/top/mk_channel.sv"
