rtl/common/wptr_pkg.sv
-f rtl/common/common.f
-f rtl/common/common_sim.f
dv/unit/fifo/wptr_fifo_harness.sv
dv/unit/fifo/wptr_fifo_tb.sv
