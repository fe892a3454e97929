`verilator_config
// The shared package serves every unit. Linted with the crossbar alone, most
// of it is unused.
lint_off -rule UNUSEDPARAM -file "*rtl/common/rz_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/rz_pkg.sv"
