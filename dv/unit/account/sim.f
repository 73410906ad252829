+define+WPTR_SIM_FLAT_RAM
rtl/common/wptr_pkg.sv
-f rtl/common/common.f
-f rtl/common/common_sim.f
rtl/account/wptr_account.sv
rtl/account/wptr_account_checker.sv
dv/unit/account/wptr_account_tb.sv
