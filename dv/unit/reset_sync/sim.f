rtl/common/wptr_pkg.sv
-f rtl/common/common.f
-f rtl/common/common_sim.f
dv/unit/reset_sync/wptr_reset_sync_tb.sv
