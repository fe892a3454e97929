`verilator_config
// Linted with the detector alone, most of the shared package is unused.
lint_off -rule UNUSEDPARAM -file "*rtl/common/rz_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/rz_pkg.sv"
