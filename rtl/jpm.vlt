`verilator_config
// The package holds the constants of every unit, so each importer leaves most unused
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/jpm_pkg.sv"
// The port reads the per-lane PRBS error counts, not the pulses they count
lint_off -rule UNUSEDSIGNAL -file "*rtl/port/jpm_port.sv" -match "*prbs_error*"
