-Wno-MULTIDRIVEN
rtl/common/wptr_pkg.sv
-f rtl/common/common.f
-f rtl/common/common_sim.f
rtl/csr/wptr_csr_pkg.sv
rtl/csr/wptr_csr_query.sv
rtl/csr/wptr_csr_counters.sv
rtl/csr/wptr_csr.sv
rtl/csr/wptr_csr_checker.sv
rtl/csr/wptr_csr_counters_checker.sv
dv/unit/csr/wptr_csr_tb.sv
