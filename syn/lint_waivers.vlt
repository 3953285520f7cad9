`verilator_config
// Each waiver names the file and the reason.

// Package constants serve every unit, and each build uses a subset of them
lint_off -rule UNUSEDPARAM -file "*rtl/common/mk_pkg.sv"

// Pins and unit outputs that wait for units not built yet, and i_pprot, which the
// interface ignores
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/mk_channel.sv"

// Unit packages hold constants for several modules, and each module uses a subset
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"
