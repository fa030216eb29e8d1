`verilator_config
// The package carries constants for every unit, and each importing instance
// reports the ones it does not use.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/bnv_pkg.sv"
