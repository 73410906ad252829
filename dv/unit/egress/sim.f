rtl/common/wptr_pkg.sv
rtl/mass_cancel/wptr_mass_cancel_pkg.sv
-f rtl/common/common.f
-f rtl/common/common_sim.f
rtl/egress/wptr_egress_credit.sv
rtl/egress/wptr_egress_stream.sv
rtl/egress/wptr_egress_queue.sv
rtl/egress/wptr_egress.sv
rtl/egress/wptr_egress_queue_checker.sv
rtl/egress/wptr_egress_checker.sv
dv/unit/egress/wptr_egress_tb.sv
