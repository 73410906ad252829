`verilator_config

// Testbench, checkers and memory models
coverage_off -file "dv/*"
coverage_off -file "*_checker.sv"
coverage_off -file "rtl/macros/*"

// The test plan cover points
coverage_on -file "dv/top/wptr_tb_cover.sv"
