rtl/common/wptr_pkg.sv
-f rtl/common/common.f
-f rtl/common/common_sim.f
rtl/ingress/wptr_init.sv
rtl/ingress/wptr_ingress_port.sv
rtl/ingress/wptr_init_checker.sv
rtl/ingress/wptr_ingress_port_checker.sv
dv/unit/ingress/wptr_ingress_model_pkg.sv
dv/unit/ingress/wptr_ingress_tb.sv
