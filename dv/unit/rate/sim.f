rtl/common/wptr_pkg.sv
-f rtl/common/common.f
-f rtl/common/common_sim.f
rtl/rate/wptr_rate_pkg.sv
rtl/rate/wptr_rate_prepare.sv
rtl/rate/wptr_rate_bucket.sv
rtl/rate/wptr_rate.sv
rtl/rate/wptr_rate_checker.sv
dv/unit/rate/wptr_rate_model_pkg.sv
dv/unit/rate/wptr_rate_tb.sv
