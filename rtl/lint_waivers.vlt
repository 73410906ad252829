`verilator_config

// The package holds constants for every unit, so any one top leaves most unused.
lint_off -rule UNUSEDPARAM -file "*rtl/common/wptr_pkg.sv"
