`verilator_config

// Testbench, checkers and memory models
coverage_off -file "dv/*"
coverage_off -file "*_checker.sv"
coverage_off -file "rtl/macros/*"
coverage_off -file "rtl/common/wptr_ram_*"

// Toggle points keep Verilator from splitting bit-chained vectors (the carry
// select of wptr_arith_adder), so it reports them as circular. The warning is
// about speed only, and the plain test build does not raise it.
lint_off -rule UNOPTFLAT
