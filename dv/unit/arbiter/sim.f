rtl/common/wptr_pkg.sv
-f rtl/common/common.f
-f rtl/common/common_sim.f
dv/unit/arbiter/wptr_arbiter_harness.sv
dv/unit/arbiter/wptr_arbiter_tb.sv
