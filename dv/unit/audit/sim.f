rtl/common/wptr_pkg.sv
-f rtl/common/common.f
-f rtl/common/common_sim.f
rtl/audit/wptr_audit_claim.sv
rtl/audit/wptr_audit_writer.sv
rtl/audit/wptr_audit.sv
rtl/audit/wptr_audit_checker.sv
dv/unit/audit/wptr_audit_tb.sv
