`verilator_config
// The package holds the constants of every unit, so each importer leaves most unused
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/jpm_pkg.sv"
