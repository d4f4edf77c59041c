`verilator_config
// The package holds the constants of every unit, so each importer leaves most unused
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/jpm_pkg.sv"
// The per-lane PRBS error pulses have no register yet, a listed known issue
lint_off -rule UNUSEDSIGNAL -file "*rtl/port/jpm_port.sv" -match "*prbs_error*"
