`verilator_config

// The package holds constants for units and the register header that do not
// all use every one of them
lint_off -rule UNUSEDPARAM -file "*rtl/gw_pkg.sv"
