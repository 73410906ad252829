rtl/common/wptr_pkg.sv
rtl/arith/wptr_arith_csa.sv
rtl/arith/wptr_arith_csa_tree.sv
rtl/arith/wptr_arith_booth.sv
rtl/arith/wptr_arith_adder.sv
rtl/arith/wptr_arith_compare.sv
rtl/arith/wptr_arith_delay.sv
rtl/arith/wptr_arith_multiplier.sv
rtl/arith/wptr_arith_divisible.sv
rtl/arith/wptr_arith_tick_band.sv
rtl/arith/wptr_arith_collar.sv
rtl/arith/wptr_arith_stale.sv
rtl/arith/wptr_arith_limits.sv
rtl/arith/wptr_arith.sv
rtl/arith/wptr_arith_checker.sv
dv/unit/arith/wptr_arith_model_pkg.sv
dv/unit/arith/wptr_arith_tb.sv
