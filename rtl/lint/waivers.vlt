`verilator_config
// The package's geometry constants are shared by units that use only some of them
lint_off -rule UNUSEDPARAM -file "*tpz_pkg.sv"
