`verilator_config

// A package holds constants for a whole unit or for every unit, and the file
// list elaborates every package for any top, so any one top leaves most unused.
lint_off -rule UNUSEDPARAM -file "*rtl/*_pkg.sv"
