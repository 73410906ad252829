rtl/common/wptr_pkg.sv
-f rtl/common/common.f
-f rtl/common/common_sim.f
dv/unit/hash/wptr_hash_harness.sv
dv/unit/hash/wptr_hash_tb.sv
