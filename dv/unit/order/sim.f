+define+WPTR_SIM_FLAT_RAM
rtl/common/wptr_pkg.sv
-f rtl/common/common.f
-f rtl/common/common_sim.f
rtl/order/wptr_order_links_pkg.sv
rtl/order/wptr_order_pkg.sv
rtl/order/wptr_order_index.sv
rtl/order/wptr_order_free.sv
rtl/order/wptr_order_resolve.sv
rtl/order/wptr_order_decide.sv
rtl/order/wptr_order_commit.sv
rtl/order/wptr_order.sv
rtl/order/wptr_order_checker.sv
rtl/order/wptr_order_free_checker.sv
rtl/order/wptr_order_index_checker.sv
dv/unit/order/wptr_order_model_pkg.sv
dv/unit/order/wptr_order_tb.sv
