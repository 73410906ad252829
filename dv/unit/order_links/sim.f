+define+WPTR_SIM_FLAT_RAM
rtl/common/wptr_pkg.sv
-f rtl/common/common.f
-f rtl/common/common_sim.f
rtl/order/wptr_order_links_pkg.sv
rtl/order/wptr_order_links.sv
rtl/order/wptr_order_links_checker.sv
dv/unit/order_links/wptr_order_links_tb.sv
