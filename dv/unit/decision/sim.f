rtl/common/wptr_pkg.sv
-f rtl/common/common.f
-f rtl/common/common_sim.f
rtl/decision/wptr_decision_pkg.sv
rtl/decision/wptr_decision_ring.sv
rtl/decision/wptr_decision_operands.sv
rtl/decision/wptr_decision.sv
rtl/decision/wptr_decision_checker.sv
dv/unit/decision/wptr_decision_tb.sv
