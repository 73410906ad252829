+define+WPTR_SIM_FLAT_RAM
rtl/common/wptr_pkg.sv
-f rtl/common/common.f
-f rtl/common/common_sim.f
rtl/csr/wptr_csr_pkg.sv
rtl/order/wptr_order_links_pkg.sv
rtl/order/wptr_order_links.sv
rtl/order/wptr_order_links_checker.sv
rtl/mass_cancel/wptr_mass_cancel_pkg.sv
rtl/mass_cancel/wptr_mass_cancel_flags.sv
rtl/mass_cancel/wptr_mass_cancel_credit.sv
rtl/mass_cancel/wptr_mass_cancel.sv
rtl/mass_cancel/wptr_mass_cancel_checker.sv
dv/unit/mass_cancel/wptr_mass_cancel_tb.sv
