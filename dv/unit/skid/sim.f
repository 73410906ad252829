rtl/common/wptr_pkg.sv
-f rtl/common/common.f
-f rtl/common/common_sim.f
dv/unit/skid/wptr_skid_tb.sv
