`verilator_config
// The package's geometry constants are shared by units that use only some of them
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/tpz_pkg.sv"
